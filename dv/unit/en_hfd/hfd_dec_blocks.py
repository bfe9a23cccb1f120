#!/usr/bin/env python3
"""Write the blocks of one en_hfd_dec test case with their expected checks, symbols and results."""
# covers: REQ-HFD-100 REQ-HFD-101 REQ-HFD-102 REQ-HFD-103 REQ-HFD-104 REQ-HFD-105
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import gen, lzc  # noqa: E402

NONE = 0
LENGTHS = 3
OVERSUB = 4
INCOMPLETE = 5
SHORT = 7
LEFTOVER = 8

MAXLEN = 11
LIT_STREAMS = 8
SEQ_STREAMS = 4
NO_FLUSH = -1


# canonical Huffman code of one class, steps 1 to 6 of the code construction

def build_code(hist):
    symbols = [x for x in range(256) if hist[x]]
    lengths = [0] * 256
    if not symbols:
        return lengths
    if len(symbols) == 1:
        lengths[symbols[0]] = 1
        return lengths
    order = sorted(symbols, key=lambda x: (hist[x], -x))
    weight = [hist[x] for x in order]
    parent = [None] * len(order)
    leaf, internal, joins = 0, [], []
    node_parent = []

    def take():
        nonlocal leaf
        head = internal[0] if internal else None
        if leaf < len(order) and (head is None or weight[leaf] <= joins[head]):
            leaf += 1
            return ("leaf", leaf - 1, weight[leaf - 1])
        internal.pop(0)
        return ("node", head, joins[head])

    for _ in range(len(order) - 1):
        first, second = take(), take()
        index = len(joins)
        joins.append(first[2] + second[2])
        node_parent.append(None)
        for kind, which, _w in (first, second):
            if kind == "leaf":
                parent[which] = index
            else:
                node_parent[which] = index
        internal.append(index)

    bits = [0] * 64
    for i in range(len(order)):
        depth, node = 1, parent[i]
        while node_parent[node] is not None:
            node = node_parent[node]
            depth += 1
        bits[depth] += 1

    for d in range(len(bits) - 1, MAXLEN, -1):
        while bits[d] > 0:
            j = d - 2
            while bits[j] == 0:
                j -= 1
            bits[d] -= 2
            bits[d - 1] += 1
            bits[j + 1] += 2
            bits[j] -= 1

    length = 1
    for x in reversed(order):
        while bits[length] == 0:
            length += 1
        lengths[x] = length
        bits[length] -= 1
    return lengths


def canonical(lengths):
    codes = {}
    code, previous = -1, 0
    for x in sorted((x for x in range(256) if lengths[x]), key=lambda x: (lengths[x], x)):
        code = 0 if code < 0 else (code + 1) << (lengths[x] - previous)
        previous = lengths[x]
        codes[x] = (code, lengths[x])
    return codes


def check_class(lengths, total):
    used = [n for n in lengths if n]
    if any(n > MAXLEN for n in lengths) or (total == 0) != (not used):
        return LENGTHS
    kraft = sum(1 << (MAXLEN - n) for n in used)
    if kraft > 2048:
        return OVERSUB
    if kraft < 2048 and (len(used) > 1 or (used and used[0] != 1)):
        return INCOMPLETE
    return NONE


def lowest(kinds):
    kinds = [k for k in kinds if k != NONE]
    return min(kinds) if kinds else NONE


def encode(symbols, codes):
    text = "".join(format(codes[x][0], "0%db" % codes[x][1]) for x in symbols)
    text += "0" * (-len(text) % 8)
    return bytes(int(text[i:i + 8], 2) for i in range(0, len(text), 8))


def decode_stream(data, count, lengths):
    """Symbols and result of one stream. A failed stream gives its decoded symbols padded with 0,
    which is what the decoder emits to keep its symbol count."""
    table = {(code, n): x for x, (code, n) in canonical(lengths).items()}
    text = "".join(format(b, "08b") for b in data)
    pos, out = 0, []
    for _ in range(count):
        for n in range(1, MAXLEN + 1):
            if pos + n <= len(text) and (int(text[pos:pos + n], 2), n) in table:
                out.append(table[(int(text[pos:pos + n], 2), n)])
                pos += n
                break
        else:
            return out + [0] * (count - len(out)), SHORT
    rest = text[pos:]
    if len(rest) >= 8 or "1" in rest:
        return out, LEFTOVER
    return out, NONE


# blocks

class Block:
    def __init__(self, lit, seq, lit_lengths=None, seq_lengths=None):
        self.lit, self.seq = list(lit), list(seq)
        self.lit_lengths = lit_lengths or build_code(histogram(self.lit))
        self.seq_lengths = seq_lengths or build_code(histogram(self.seq))
        self.drop = False
        self.flush_at = NO_FLUSH
        self.streams = None

    def counts(self):
        lit = [(len(self.lit) + 7 - s) >> 3 for s in range(LIT_STREAMS)]
        seq = [(len(self.seq) + 3 - s) >> 2 for s in range(SEQ_STREAMS)]
        return lit + seq

    def check(self):
        return lowest([check_class(self.lit_lengths, len(self.lit)),
                       check_class(self.seq_lengths, len(self.seq))])

    def encode(self):
        lit_codes, seq_codes = canonical(self.lit_lengths), canonical(self.seq_lengths)
        self.streams = [encode(self.lit[s::LIT_STREAMS], lit_codes) for s in range(LIT_STREAMS)]
        self.streams += [encode(self.seq[s::SEQ_STREAMS], seq_codes) for s in range(SEQ_STREAMS)]
        return self

    def expected(self):
        results, symbols = [], []
        for s, count in enumerate(self.counts()):
            lengths = self.lit_lengths if s < LIT_STREAMS else self.seq_lengths
            out, result = decode_stream(self.streams[s], count, lengths)
            symbols.append(out)
            results.append(result)
        kind = SHORT if SHORT in results else LEFTOVER if LEFTOVER in results else NONE
        return symbols, kind


def histogram(data):
    hist = [0] * 256
    for x in data:
        hist[x] += 1
    return hist


def skewed(rnd, count, alphabet, ratio):
    """Symbols whose counts fall off by ratio, so the code reaches the length limit."""
    values = rnd.sample(range(256), alphabet)
    weights = [ratio ** i for i in range(alphabet)]
    return rnd.choices(values, weights, k=count)


def random_block(rnd, lit_max, seq_max):
    lit_total = rnd.choice([0, rnd.randint(1, 20), rnd.randint(1, lit_max), rnd.randint(1, lit_max)])
    seq_total = rnd.choice([0, rnd.randint(1, 12), rnd.randint(1, seq_max), rnd.randint(1, seq_max)])
    if lit_total + seq_total == 0:
        lit_total = 1

    def draw(count):
        shape = rnd.randrange(4)
        if shape == 0:
            return [rnd.randrange(256) for _ in range(count)]
        if shape == 1:
            return skewed(rnd, count, rnd.randint(2, 40), rnd.uniform(0.4, 0.8))
        if shape == 2:
            return [rnd.choice(b"etaoin shrdlu") for _ in range(count)]
        return skewed(rnd, count, rnd.randint(2, 256), rnd.uniform(0.9, 0.99))
    return Block(draw(lit_total), draw(seq_total))


def classify(payload):
    """Literals and sequence bytes of an LZ4 block, by the syntactic parse."""
    lit, seq, p, n = [], [], 0, len(payload)
    while True:
        token = payload[p]
        seq.append(token)
        p += 1
        length = token >> 4
        if length == 15:
            while True:
                seq.append(payload[p])
                length += payload[p]
                p += 1
                if payload[p - 1] != 255:
                    break
        lit += payload[p:p + length]
        p += length
        if p == n:
            return lit, seq
        seq += payload[p:p + 2]
        p += 2
        if token & 15 == 15:
            while True:
                seq.append(payload[p])
                p += 1
                if payload[p - 1] != 255:
                    break


def two_to_one(seed):
    return Block(*classify(lzc.compress(gen.gen_2to1(65536, seed))))


def coded_streams(block):
    return [s for s, count in enumerate(block.counts()) if count > 0]


def damage_short(rnd, block):
    """Cuts the last byte of a stream of two or more bytes."""
    streams = [s for s in coded_streams(block) if len(block.streams[s]) >= 2]
    if not streams:
        return False
    s = rnd.choice(streams)
    block.streams[s] = block.streams[s][:-1]
    return True


def code_bits(block, s):
    if s < LIT_STREAMS:
        symbols, codes = block.lit[s::LIT_STREAMS], canonical(block.lit_lengths)
    else:
        symbols, codes = block.seq[s - LIT_STREAMS::SEQ_STREAMS], canonical(block.seq_lengths)
    return sum(codes[x][1] for x in symbols)


def damage_leftover(rnd, block, padding):
    """Sets a padding bit, or appends a byte, a zero byte behind a whole last byte when there is
    one, because exactly 8 zero bits is the least that is LEFTOVER."""
    streams = coded_streams(block)
    whole = [s for s in streams if code_bits(block, s) % 8 == 0]
    partial = [s for s in streams if code_bits(block, s) % 8 != 0]
    if padding:
        if not partial:
            return False
        s = rnd.choice(partial)
        data = bytearray(block.streams[s])
        data[-1] |= 1 << rnd.randrange(8 - code_bits(block, s) % 8)
    elif whole and rnd.random() < 0.7:
        s = rnd.choice(whole)
        data = bytearray(block.streams[s]) + bytes(rnd.choice([1, 1, 1, 4, 5, 9, 16]))
    else:
        s = rnd.choice(streams)
        data = bytearray(block.streams[s]) + bytes([rnd.randrange(256)])
    block.streams[s] = bytes(data)
    return True


def one_symbol(rnd, bad_bit):
    lit = [rnd.randrange(256)] * rnd.randint(1, 100)
    block = Block(lit, [rnd.randrange(256) for _ in range(rnd.randint(1, 60))]).encode()
    if bad_bit:
        s = rnd.choice(coded_streams(block)[:LIT_STREAMS])
        data = bytearray(block.streams[s])
        data[0] |= 0x80 >> rnd.randrange(min(8, block.counts()[s]))
        block.streams[s] = bytes(data)
    return block


def bad_code(rnd, kind):
    block = random_block(rnd, 600, 200)
    while len(block.lit) < 2 or len(set(block.lit)) < 3:
        block = random_block(rnd, 600, 200)
    lengths = list(block.lit_lengths)
    used = [x for x in range(256) if lengths[x]]
    free = [x for x in range(256) if not lengths[x]]
    if kind == "long":
        lengths[rnd.choice(used)] = rnd.randint(12, 15)
    elif kind == "long_unused":
        lengths[rnd.choice(free)] = 12
    elif kind == "oversub":
        lengths[rnd.choice(free)] = rnd.randint(1, MAXLEN)
    elif kind == "incomplete":
        deepest = max(used, key=lambda x: lengths[x])
        lengths[deepest] = 0
    elif kind == "short_len":
        x = min(used, key=lambda x: lengths[x])
        lengths[x] = 0 if lengths[x] == MAXLEN else lengths[x] + 1
    elif kind == "empty_with_length":
        block.seq = []
        block.seq_lengths = [0] * 256
        block.seq_lengths[rnd.randrange(256)] = 1
    elif kind == "total_without_length":
        block.seq = block.seq or [7]
        block.seq_lengths = [0] * 256
    elif kind == "one_long":
        lengths = [0] * 256
        lengths[block.lit[0]] = 2
        block.lit = [block.lit[0]] * len(block.lit)
    block.lit_lengths = lengths
    block.streams = [b""] * 12
    return block


def case_random(rnd, args):
    blocks = [random_block(rnd, args.lit_max, args.seq_max).encode() for _ in range(args.blocks)]
    for block in blocks:
        if rnd.random() < 0.1:
            block.drop = True
    return blocks


def case_special(rnd, args):
    blocks = []
    for _ in range(args.blocks):
        pick = rnd.randrange(10)
        if pick == 0:
            blocks.append(one_symbol(rnd, False))
        elif pick == 1:
            blocks.append(one_symbol(rnd, True))
        elif pick == 2:
            lit = skewed(rnd, rnd.randint(2000, 6000), rnd.randint(20, 40), 0.5)
            blocks.append(Block(lit, []).encode())
        elif pick == 3:
            blocks.append(Block([], [rnd.randrange(256) for _ in range(rnd.randint(1, 300))]).encode())
        elif pick in (4, 5):
            blocks.append(bad_code(rnd, rnd.choice(
                ["long", "long_unused", "oversub", "incomplete", "short_len",
                 "empty_with_length", "total_without_length", "one_long"])))
        elif pick == 9:
            block = random_block(rnd, 1500, 500).encode()
            damage_leftover(rnd, block, False)
            damage_short(rnd, block)
            blocks.append(block)
        else:
            block = random_block(rnd, 1500, 500).encode()
            done = {6: lambda: damage_short(rnd, block),
                    7: lambda: damage_leftover(rnd, block, False),
                    8: lambda: damage_leftover(rnd, block, True)}[pick]()
            if not done:
                damage_leftover(rnd, block, False)
            blocks.append(block)
    return blocks


def case_flush(rnd, args):
    blocks = [random_block(rnd, args.lit_max, args.seq_max).encode() for _ in range(args.blocks)]
    for block in blocks:
        if rnd.random() < 0.5 and block.check() == NONE:
            block.flush_at = rnd.randint(1, max(1, max(block.counts()) // 2))
    return blocks


def case_rate(rnd, args):
    raw = Block(gen.gen_2to1(65536, rnd.randrange(1 << 30)), []).encode()
    return [raw] + [two_to_one(rnd.randrange(1 << 30)).encode() for _ in range(args.blocks)]


def word_aligned(rnd, count, lengths):
    """Symbols of one stream whose codewords fill whole 32-bit words and end with an 11-bit code,
    so that the decoder can finish its last symbol before the next word arrives."""
    used = [x for x in range(256) if lengths[x]]
    longest = [x for x in used if lengths[x] == MAXLEN]
    while True:
        symbols = [rnd.choice(used) for _ in range(count - 1)] + [rnd.choice(longest)]
        if sum(lengths[x] for x in symbols) % 32 == 0:
            return symbols


def case_tail(rnd, args):
    blocks = []
    for _ in range(args.blocks):
        lengths = build_code(histogram(skewed(rnd, 4000, 40, 0.55)))
        lit_total = rnd.randint(8 * 20, 8 * 60)
        streams = [word_aligned(rnd, (lit_total + 7 - s) >> 3, lengths) for s in range(LIT_STREAMS)]
        lit = [streams[i % LIT_STREAMS][i // LIT_STREAMS] for i in range(lit_total)]
        block = Block(lit, [], lit_lengths=lengths).encode()
        for s in range(LIT_STREAMS):
            if rnd.random() < 0.1:
                block.streams[s] += bytes(rnd.choice([1, 4, 8]))
        blocks.append(block)
    return blocks


CASES = {"random": case_random, "special": case_special, "flush": case_flush, "rate": case_rate,
         "tail": case_tail}


def lengths_words(block):
    words = []
    for lengths in (block.lit_lengths, block.seq_lengths):
        for w in range(4):
            value = 0
            for i in range(64):
                value |= lengths[64 * w + i] << (4 * i)
            words.append("%064x" % value)
    return words


def write(blocks, path):
    with open(path, "w") as out:
        out.write("%d\n" % len(blocks))
        for block in blocks:
            kind = block.check()
            if kind != NONE:
                block.drop = True
            symbols, result = block.expected() if not block.drop else ([[]] * 12, NONE)
            out.write("%d %d %d %d %d %d\n" % (len(block.lit), len(block.seq), kind, int(block.drop),
                                               result, block.flush_at))
            out.write("\n".join(lengths_words(block)) + "\n")
            for s in range(12):
                data = block.streams[s] if not block.drop else b""
                count = block.counts()[s] if not block.drop else 0
                padded = data + bytes(-len(data) % 4)
                words = [padded[i:i + 4].hex() for i in range(0, len(padded), 4)]
                out.write("%d %d %s %s\n" % (len(data), count, " ".join(words),
                                             " ".join("%02x" % x for x in symbols[s])))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=20)
    parser.add_argument("--lit-max", type=int, default=3000)
    parser.add_argument("--seq-max", type=int, default=1000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rnd = random.Random(args.seed)
    blocks = CASES[args.case](rnd, args)
    os.makedirs(args.out, exist_ok=True)
    write(blocks, os.path.join(args.out, "blocks.txt"))
    kinds = [b.check() for b in blocks]
    results = [b.expected()[1] for b in blocks if not b.drop]
    longest = max(max(b.lit_lengths + b.seq_lengths) for b in blocks if b.check() == NONE)
    print("%d blocks, checks %s, results %s, longest code %d bits" % (
        len(blocks), {k: kinds.count(k) for k in sorted(set(kinds))},
        {k: results.count(k) for k in sorted(set(results))}, longest))


if __name__ == "__main__":
    main()
