"""Archive format: byte classes, canonical codes, archive blocks and objects."""

import struct

import numpy as np

from .block import HEADER_BYTES, crc32c

BLOCK_BYTES = 65536
ARC_BIT = 1 << 30
RAW_BIT = 1 << 31
SLEN_MASK = (1 << 17) - 1
STREAMS = 12
LIT_STREAMS = 8
SEQ_STREAMS = 4
MAXLEN = 11
MAXDEPTH = 24
KRAFT = 1 << MAXLEN
DESC_BYTES = 296
MARGIN = 512

D_FORM = 0
D_SRCLEN = 1
D_CRC = 4
D_LIT = 8
D_SEQ = 11
D_ZERO = 14
D_SLEN = 16
D_LITCODE = 40
D_SEQCODE = 168

REJ_NONE = 0
REJ_RESERVED = 1
REJ_SOURCE = 2
REJ_LENGTHS = 3
REJ_OVERSUB = 4
REJ_INCOMPLETE = 5
REJ_STORED = 6
REJ_SHORT = 7
REJ_LEFTOVER = 8
REJ_PARSE = 9
REJ_CRC = 10

LITERAL = 0
SEQUENCE = 1


def header_fields(header):
    (word,) = struct.unpack("<Q", bytes(header[:HEADER_BYTES]))
    return word & SLEN_MASK, bool(word & ARC_BIT), bool(word & RAW_BIT), word >> 32


def make_header(slen, archive, raw, crc):
    word = slen | (ARC_BIT if archive else 0) | (RAW_BIT if raw else 0) | crc << 32
    return struct.pack("<Q", word)


def _extension(payload, p, n, classes):
    """Length extension bytes from p; returns (added, next p) or None past the end."""
    added = 0
    while True:
        if p >= n:
            return None
        value = payload[p]
        classes[p] = SEQUENCE
        p += 1
        added += value
        if value != 255:
            return added, p


def classify(payload, raw):
    n = len(payload)
    if raw:
        return [LITERAL] * n
    classes = [LITERAL] * n
    p = 0
    while True:
        if p >= n:
            return None
        token = payload[p]
        classes[p] = SEQUENCE
        p += 1

        literals = token >> 4
        if literals == 15:
            step = _extension(payload, p, n, classes)
            if step is None:
                return None
            literals += step[0]
            p = step[1]

        if p + literals > n:
            return None
        p += literals
        if p == n:
            return classes

        if p + 2 > n:
            return None
        classes[p] = classes[p + 1] = SEQUENCE
        p += 2
        if token & 15 == 15:
            step = _extension(payload, p, n, classes)
            if step is None:
                return None
            p = step[1]


def split_classes(payload, classes):
    data = np.frombuffer(bytes(payload), dtype=np.uint8)[:len(classes)]
    kind = np.frombuffer(bytes(classes), dtype=np.uint8)[:len(data)]
    return data[kind == LITERAL].tobytes(), data[kind == SEQUENCE].tobytes()


def histogram(data):
    return np.bincount(np.frombuffer(bytes(data), dtype=np.uint8), minlength=256).tolist()


def build_code(hist, stats=None):
    lengths = [0] * 256
    used = [s for s in range(256) if hist[s]]
    m = len(used)
    if m == 0:
        return lengths
    if m == 1:
        lengths[used[0]] = 1
        return lengths

    # sort
    order = sorted(used, key=lambda s: (hist[s], -s))

    # merge
    weight = [hist[s] for s in order] + [0] * (m - 1)
    parent = [0] * (2 * m - 1)
    leaf = 0
    inner = m
    created = m
    for _ in range(m - 1):
        pair = []
        for _ in range(2):
            if leaf < m and (inner >= created or weight[leaf] <= weight[inner]):
                pair.append(leaf)
                leaf += 1
            else:
                pair.append(inner)
                inner += 1
        weight[created] = weight[pair[0]] + weight[pair[1]]
        parent[pair[0]] = parent[pair[1]] = created
        created += 1

    depth = [0] * (2 * m - 1)
    for node in range(2 * m - 3, -1, -1):
        depth[node] = depth[parent[node]] + 1
    top = max(depth[:m])
    assert top <= MAXDEPTH, top
    bits = [0] * (MAXDEPTH + 1)
    for node in range(m):
        bits[depth[node]] += 1

    # limit
    steps = 0
    for d in range(MAXDEPTH, MAXLEN, -1):
        while bits[d] > 0:
            j = d - 2
            while bits[j] == 0:
                j -= 1
            steps += d - 1 - j
            bits[d] -= 2
            bits[d - 1] += 1
            bits[j + 1] += 2
            bits[j] -= 1

    if stats is not None:
        stats.update(symbols=m, depth=top, limit_steps=steps)

    # assign
    position = m - 1
    for length in range(1, MAXLEN + 1):
        for _ in range(bits[length]):
            lengths[order[position]] = length
            position -= 1
    return lengths


def canonical(lengths):
    codes = [0] * 256
    code = 0
    previous = 0
    first = True
    for symbol in sorted((s for s in range(256) if lengths[s]), key=lambda s: (lengths[s], s)):
        if first:
            first = False
        else:
            code = (code + 1) << (lengths[symbol] - previous)
        codes[symbol] = code
        previous = lengths[symbol]
    return codes


def kraft(lengths):
    return sum(1 << (MAXLEN - length) for length in lengths if length)


def pack_stream(symbols, lengths, codes):
    """Codewords first bit first, the last byte padded with zeros."""
    symbols = np.frombuffer(bytes(symbols), dtype=np.uint8)
    width = np.array(lengths, dtype=np.int64)[symbols]
    code = np.array(codes, dtype=np.int64)[symbols]
    total = int(width.sum())
    if total == 0:
        return b""
    start = np.cumsum(width) - width
    place = np.arange(MAXLEN)
    used = place[None, :] < width[:, None]
    value = (code[:, None] >> np.maximum(width[:, None] - 1 - place[None, :], 0)) & 1
    bits = np.zeros(total + (-total % 8), dtype=np.uint8)
    bits[(start[:, None] + place[None, :])[used]] = value[used]
    return np.packbits(bits).tobytes()


def nibbles(lengths):
    return bytes(lengths[2 * i] | lengths[2 * i + 1] << 4 for i in range(128))


def archive_payload(payload, raw, classes):
    """Archive payload of a source form whose classes are known."""
    literals, sequence = split_classes(payload, classes)
    lit_lengths = build_code(histogram(literals))
    seq_lengths = build_code(histogram(sequence))
    lit_codes = canonical(lit_lengths)
    seq_codes = canonical(seq_lengths)

    streams = [pack_stream(literals[s::LIT_STREAMS], lit_lengths, lit_codes)
               for s in range(LIT_STREAMS)]
    streams += [pack_stream(sequence[s::SEQ_STREAMS], seq_lengths, seq_codes)
                for s in range(SEQ_STREAMS)]

    n = len(payload)
    descriptor = bytearray(DESC_BYTES)
    descriptor[D_FORM] = 1 if raw else 0
    descriptor[D_SRCLEN:D_SRCLEN + 3] = n.to_bytes(3, "little")
    descriptor[D_CRC:D_CRC + 4] = crc32c(payload).to_bytes(4, "little")
    descriptor[D_LIT:D_LIT + 3] = len(literals).to_bytes(3, "little")
    descriptor[D_SEQ:D_SEQ + 3] = len(sequence).to_bytes(3, "little")
    for i, stream in enumerate(streams):
        struct.pack_into("<H", descriptor, D_SLEN + 2 * i, len(stream))
    descriptor[D_LITCODE:D_LITCODE + 128] = nibbles(lit_lengths)
    descriptor[D_SEQCODE:D_SEQCODE + 128] = nibbles(seq_lengths)
    return bytes(descriptor) + b"".join(streams)


def encode_block(header, payload):
    header = bytes(header)
    payload = bytes(payload)
    slen, archive, raw, crc = header_fields(header)
    if archive or not 1 <= len(payload) <= BLOCK_BYTES:
        return header + payload
    classes = classify(payload, raw)
    if classes is None:
        return header + payload
    coded = archive_payload(payload, raw, classes)
    if len(coded) > len(payload) - MARGIN:
        return header + payload
    return make_header(len(coded), True, False, crc) + coded


def frame(obj):
    """Blocks of an object as (header, payload, whole); the tail after a bad header is one piece."""
    obj = bytes(obj)
    pieces = []
    offset = 0
    while offset < len(obj):
        if len(obj) - offset < HEADER_BYTES:
            pieces.append((obj[offset:], b"", False))
            break
        header = obj[offset:offset + HEADER_BYTES]
        slen, archive, raw, _ = header_fields(header)
        if slen == 0 or slen > BLOCK_BYTES or (archive and raw):
            pieces.append((obj[offset:], b"", False))
            break
        payload = obj[offset + HEADER_BYTES:offset + HEADER_BYTES + slen]
        pieces.append((header, payload, len(payload) == slen))
        offset += HEADER_BYTES + slen
    return pieces


def encode_object(obj):
    out = []
    for header, payload, whole in frame(obj):
        out.append(encode_block(header, payload) if whole else header + payload)
    return b"".join(out)


def descriptor_kinds(slen, payload):
    """Kinds 1 to 6 from the descriptor and the stored length."""
    kinds = set()

    # A descriptor cut short by the stored length is not read, so only kind 6 is reported.
    if slen < DESC_BYTES:
        return {REJ_STORED}
    d = payload
    n = int.from_bytes(d[D_SRCLEN:D_SRCLEN + 3], "little")
    lit_total = int.from_bytes(d[D_LIT:D_LIT + 3], "little")
    seq_total = int.from_bytes(d[D_SEQ:D_SEQ + 3], "little")
    raw = d[D_FORM] & 1

    if d[D_FORM] >> 1 or d[D_ZERO] or d[D_ZERO + 1]:
        kinds.add(REJ_RESERVED)

    if n == 0 or n > BLOCK_BYTES or lit_total + seq_total != n or (raw and seq_total):
        kinds.add(REJ_SOURCE)

    for base, total in ((D_LITCODE, lit_total), (D_SEQCODE, seq_total)):
        lengths = [length for pair in d[base:base + 128] for length in (pair & 15, pair >> 4)]
        used = [length for length in lengths if length]

        # sums in units of 2^-4 so that lengths over 11 count exactly
        scaled = sum(1 << (15 - length) for length in used)
        if any(length > MAXLEN for length in used) or (total == 0) != (not used):
            kinds.add(REJ_LENGTHS)
        if scaled > KRAFT << 4:
            kinds.add(REJ_OVERSUB)
        if (len(used) > 1 and scaled < KRAFT << 4) or (len(used) == 1 and used[0] != 1):
            kinds.add(REJ_INCOMPLETE)

    streams = sum(struct.unpack_from("<12H", d, D_SLEN))
    if slen != DESC_BYTES + streams or slen > n - MARGIN:
        kinds.add(REJ_STORED)
    return kinds


def decode_table(lengths, codes):
    """Symbol and length of every 11-bit window; length 0 where no codeword starts."""
    table = [(0, 0)] * KRAFT
    for s in range(256):
        if lengths[s]:
            shift = MAXLEN - lengths[s]
            low = codes[s] << shift
            table[low:low + (1 << shift)] = [(s, lengths[s])] * (1 << shift)
    return table


def read_stream(data, count, table):
    """Symbols of one stream and the kinds 7 and 8 that hold for it."""
    bits = len(data) * 8
    padded = np.frombuffer(bytes(data) + bytes(3), dtype=np.uint8).astype(np.uint32)
    windows = (padded[:-2] << 16 | padded[1:-1] << 8 | padded[2:]).tolist()
    position = 0
    symbols = []
    for _ in range(count):
        symbol, length = table[windows[position >> 3] >> (13 - (position & 7)) & (KRAFT - 1)]
        if length == 0 or position + length > bits:
            return symbols, {REJ_SHORT}
        symbols.append(symbol)
        position += length
    rest = bits - position
    if rest >= 8 or (rest and data[-1] & ((1 << rest) - 1)):
        return symbols, {REJ_LEFTOVER}
    return symbols, set()


def rebuild(literal_streams, sequence_streams, n):
    """Source form merged by the parse; None when the parse does not end at n."""
    literals = interleave(literal_streams, LIT_STREAMS)
    sequence = interleave(sequence_streams, SEQ_STREAMS)
    if literals is None or sequence is None:
        return rebuild_by_symbol(literal_streams, sequence_streams, n)
    lit_total = len(literals)
    seq_total = len(sequence)
    out = bytearray()
    lit = seq = 0

    def extension(seq):
        added = 0
        while True:
            if seq >= seq_total:
                return None, seq
            value = sequence[seq]
            seq += 1
            added += value
            if value != 255:
                return added, seq

    while True:
        mark = seq
        if seq >= seq_total:
            return None
        token = sequence[seq]
        seq += 1
        count = token >> 4
        if count == 15:
            added, seq = extension(seq)
            if added is None:
                return None
            count += added
        out += sequence[mark:seq]
        if lit + count > lit_total:
            return None
        out += literals[lit:lit + count]
        lit += count
        if len(out) == n:
            return bytes(out) if lit == lit_total and seq == seq_total else None
        if seq + 2 > seq_total:
            return None
        mark = seq
        seq += 2
        if token & 15 == 15:
            added, seq = extension(seq)
            if added is None:
                return None
        out += sequence[mark:seq]


def interleave(streams, count):
    """Bytes of streams taken in turn, or None when their lengths do not allow it."""
    total = sum(len(s) for s in streams)
    if any(len(streams[s]) != (total + count - 1 - s) // count for s in range(count)):
        return None
    out = bytearray(total)
    for s in range(count):
        out[s::count] = bytes(streams[s])
    return bytes(out)


def rebuild_by_symbol(literal_streams, sequence_streams, n):
    """Source form merged by the parse, one symbol at a time."""
    lit_total = sum(len(s) for s in literal_streams)
    seq_total = sum(len(s) for s in sequence_streams)
    out = bytearray()
    taken = [0, 0]

    def take(kind):
        if kind == LITERAL:
            if taken[0] >= lit_total:
                return None
            value = literal_streams[taken[0] % LIT_STREAMS][taken[0] // LIT_STREAMS]
        else:
            if taken[1] >= seq_total:
                return None
            value = sequence_streams[taken[1] % SEQ_STREAMS][taken[1] // SEQ_STREAMS]
        taken[kind] += 1
        out.append(value)
        return value

    def extension():
        added = 0
        while True:
            value = take(SEQUENCE)
            if value is None:
                return None
            added += value
            if value != 255:
                return added

    while True:
        token = take(SEQUENCE)
        if token is None:
            return None
        literals = token >> 4
        if literals == 15:
            added = extension()
            if added is None:
                return None
            literals += added
        for _ in range(literals):
            if take(LITERAL) is None:
                return None
        if len(out) == n:
            return bytes(out) if taken == [lit_total, seq_total] else None
        for _ in range(2):
            if take(SEQUENCE) is None:
                return None
        if token & 15 == 15 and extension() is None:
            return None


def decode_block(header, payload):
    header = bytes(header)
    payload = bytes(payload)
    slen, archive, raw, crc = header_fields(header)
    if not archive or raw:
        return header + payload, False, set()

    kinds = descriptor_kinds(slen, payload)
    if kinds:
        return header + payload, True, kinds

    d = payload
    form_raw = bool(d[D_FORM] & 1)
    n = int.from_bytes(d[D_SRCLEN:D_SRCLEN + 3], "little")
    lit_total = int.from_bytes(d[D_LIT:D_LIT + 3], "little")
    seq_total = int.from_bytes(d[D_SEQ:D_SEQ + 3], "little")
    lengths = [[length for pair in d[base:base + 128] for length in (pair & 15, pair >> 4)]
               for base in (D_LITCODE, D_SEQCODE)]
    tables = [decode_table(lengths[c], canonical(lengths[c])) for c in (LITERAL, SEQUENCE)]
    out_header = make_header(n, False, form_raw, crc)

    # streams
    sizes = struct.unpack_from("<12H", d, D_SLEN)
    offset = DESC_BYTES
    decoded = []
    for s in range(STREAMS):
        data = d[offset:offset + sizes[s]]
        offset += sizes[s]
        if s < LIT_STREAMS:
            count = (lit_total + LIT_STREAMS - 1 - s) // LIT_STREAMS
            cls = LITERAL
        else:
            count = (seq_total + SEQ_STREAMS - 1 - (s - LIT_STREAMS)) // SEQ_STREAMS
            cls = SEQUENCE
        symbols, found = read_stream(data, count, tables[cls])
        kinds |= found
        decoded.append(symbols)

    # A short stream leaves the rest of the block undefined, so the parse and CRC
    # kinds are counted as holding as well.
    if REJ_SHORT in kinds:
        return out_header + bytes(n), True, kinds | {REJ_PARSE, REJ_CRC}

    if form_raw:
        source = bytearray(n)
        for s in range(LIT_STREAMS):
            source[s::LIT_STREAMS] = bytes(decoded[s])
        source = bytes(source)
    else:
        source = rebuild(decoded[:LIT_STREAMS], decoded[LIT_STREAMS:], n)
        if source is None:
            return out_header + bytes(n), True, kinds | {REJ_PARSE, REJ_CRC}

    expected = int.from_bytes(d[D_CRC:D_CRC + 4], "little")
    if crc32c(source) != expected:
        kinds.add(REJ_CRC)
    if kinds:
        return out_header + bytes(n), True, kinds
    return out_header + source, False, kinds


def decode_object(obj):
    out = []
    blocks = []
    for header, payload, whole in frame(obj):
        if whole:
            data, bad, kinds = decode_block(header, payload)
        else:
            data, bad, kinds = header + payload, False, set()
        blocks.append({"offset": sum(len(x) for x in out), "length": len(data), "bad": bad,
                       "kinds": kinds, "whole": whole})
        out.append(data)
    return b"".join(out), blocks


def stream_bytes(payload):
    return struct.unpack_from("<12H", payload, D_SLEN)


def construction_cycles(payload, classes):
    """Code construction of one block, both classes in parallel."""
    per_class = []
    for part in split_classes(payload, classes):
        stats = {"symbols": 0, "limit_steps": 0}
        build_code(histogram(part), stats)
        m = stats["symbols"]

        # insertion sort, merges, depth pass, limit, assign
        per_class.append(256 + 2 * max(m - 1, 0) + stats["limit_steps"] + m)

    # Codewords are made while the tables are written, and both classes share the one
    # table port, so the classes follow each other there.
    return max(per_class) + MAXLEN + 2 * 256


def stage_cycles(header, payload, fill_bytes=16, encode_bytes=8, drain_bytes=32,
                 hfd_fill_bytes=32):
    """Cycles of each coder stage for one block, or None for a block that cannot be coded."""
    _, archive, raw, _ = header_fields(header)
    classes = None if archive else classify(payload, raw)
    if classes is None:
        return None
    coded = encode_block(header, payload)
    literals = classes.count(LITERAL)
    sequence = len(classes) - literals
    return {
        "source": len(payload),
        "plen": len(coded) - HEADER_BYTES,
        "literal_share": literals / len(payload),
        "fill": -(-len(payload) // fill_bytes),
        "build": construction_cycles(payload, classes),
        "encode": -(-len(payload) // encode_bytes),
        "drain": -(-len(coded) // drain_bytes),
        "hfd_fill": -(-len(coded) // hfd_fill_bytes),
        "decode": max(-(-literals // LIT_STREAMS), -(-sequence // SEQ_STREAMS)),
    }
