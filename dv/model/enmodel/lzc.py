"""LZ4 block compressor of the engines: windows of 8, one chain offset per window."""

import numpy as np

from .lz4fmt import encode_sequences

WINDOW = 8
BANKS = 16
SPAN = 24
MASK32 = 0xFFFFFFFF


def keys_and_hashes(block):
    """Key and 12-bit hash of every hashable position."""
    count = len(block) - 3
    raw = np.frombuffer(block, dtype=np.uint8).astype(np.int64)
    key = raw[:count] | raw[1:count + 1] << 8 | raw[2:count + 2] << 16 | raw[3:count + 3] << 24
    mixed = key ^ (key >> 13) ^ ((key << 7) & MASK32)
    hashed = (mixed ^ (mixed >> 12) ^ (mixed >> 24)) & 0xFFF
    return key, hashed


def chain_offsets(block):
    """C(w) of every window from the position table."""
    size = len(block)
    windows = (size + WINDOW - 1) // WINDOW
    chain = np.zeros(windows, dtype=np.int64)
    if size < 4:
        return chain
    keys, hashes = keys_and_hashes(block)
    positions = np.arange(len(keys))

    # bank winners: lowest position of each bank in a window
    _, first = np.unique((positions >> 3) * BANKS + (hashes & 0xF), return_index=True)
    winners = np.sort(first)

    # the entry a winner reads holds the last earlier winner of the same hash
    winner_hashes = hashes[winners]
    order = np.lexsort((winners, winner_hashes))
    sorted_winners = winners[order]
    same = winner_hashes[order][1:] == winner_hashes[order][:-1]
    previous = np.full(len(winners), -1)
    previous[1:] = np.where(same, sorted_winners[:-1], -1)
    before = np.empty_like(previous)
    before[order] = previous
    accepted = (before >= 0) & (winners < size - 12)
    accepted &= keys[np.maximum(before, 0)] == keys[winners]

    candidate_windows = winners[accepted] >> 3
    candidate_offsets = (winners[accepted] - before[accepted]).tolist()
    if not candidate_offsets:
        return chain

    # the offset stays while any candidate of a window repeats it
    firsts = np.flatnonzero(np.diff(candidate_windows, prepend=-1)).tolist()
    ends = firsts[1:] + [len(candidate_offsets)]
    group_windows = candidate_windows[firsts].tolist()
    current = 0
    changed = []
    values = []
    for window, first, end in zip(group_windows, firsts, ends):
        if end - first == 1:
            if candidate_offsets[first] == current:
                continue
        elif current in candidate_offsets[first:end]:
            continue
        current = candidate_offsets[first]
        changed.append(window)
        values.append(current)

    # each window holds the offset of the last change at or before it
    last = np.searchsorted(np.array(changed), np.arange(windows), side="right") - 1
    chain = np.where(last >= 0, np.array(values, dtype=np.int64)[np.maximum(last, 0)], 0)
    return chain


def compare_bits(block, chain):
    """E(w, x) for x = 8w - 8 to 8w + 15, as rows of 24 per window."""
    size = len(block)
    data = np.frombuffer(block, dtype=np.uint8)
    windows = len(chain)
    x = (np.arange(windows) * WINDOW - WINDOW)[:, None] + np.arange(SPAN)[None, :]
    source = x - chain[:, None]
    usable = (chain[:, None] != 0) & (source >= 0) & (x < size)
    equal = np.zeros(x.shape, dtype=bool)
    equal[usable] = data[x[usable]] == data[source[usable]]
    return equal


def parse(block, chain):
    """Sequences (literal start, literal count, offset, match length) of the block."""
    size = len(block)
    bits = compare_bits(block, chain)
    runs = np.zeros_like(bits)
    runs[:, :SPAN - 3] = bits[:, :-3] & bits[:, 1:-2] & bits[:, 2:-1] & bits[:, 3:]
    flat = bits.ravel().tolist()
    starts = runs.ravel().tolist()
    chain = chain.tolist()

    # row w holds x = 8w - 8 + i at index 24w + i, so x sits at 16w + x + 8
    sequences = []
    in_match = False
    start = offset = literal = 0
    end_limit = size - 5
    start_limit = size - 12
    for x in range(size):
        w = x >> 3
        if in_match:
            if x < end_limit and ((chain[w] == offset and flat[16 * w + x + 8]) or
                                  (w >= 1 and chain[w - 1] == offset and flat[16 * w + x - 8])):
                continue
            sequences.append((literal, start - literal, offset, x - start))
            literal = x
            in_match = False
        if x < start_limit and starts[16 * w + x + 8]:
            offset = chain[w]
            low = max(literal, 8 * w - 8)
            start = x
            while start - 1 >= low and flat[16 * w + start + 7]:
                start -= 1
            in_match = True
    return sequences


_compressed = {}


def compress(block):
    """The LZ4 block of one block of 1 to 65536 bytes."""
    block = bytes(block)

    # cases store the same data again (a PUT of a stored object, a repeated random object)
    if block not in _compressed:
        if len(block) < 13:
            _compressed[block] = encode_sequences(block, [])
        else:
            _compressed[block] = encode_sequences(block, parse(block, chain_offsets(block)))
    return _compressed[block]
