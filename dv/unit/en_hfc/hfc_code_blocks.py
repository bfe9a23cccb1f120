#!/usr/bin/env python3
"""Write the blocks of one en_hfc_code test case and the results the reference model expects."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import archive, gen, lzc  # noqa: E402


def expect(form, raw):
    """The result of en_hfc_code for one block, and its code tables when it is kept."""
    classes = archive.classify(form, raw)
    if classes is None:
        return {"parse": 0, "keep": 0, "lit": 0, "seq": 0, "plen": 0, "slen": [0] * 12,
                "tables": [], "classes": None}
    literals, sequence = archive.split_classes(form, classes)
    coded = archive.archive_payload(form, raw, classes)
    plen = len(coded)
    keep = plen + archive.MARGIN <= len(form)
    tables = []
    if keep:
        for data in (literals, sequence):
            lengths = archive.build_code(archive.histogram(data))
            tables.append(list(zip(lengths, archive.canonical(lengths))))
    return {"parse": 1, "keep": int(keep), "lit": len(literals), "seq": len(sequence),
            "plen": plen, "slen": list(archive.stream_bytes(coded)), "tables": tables,
            "classes": classes}


# sources
def lz4_sequences(rnd, count, literal_choices, match_choices):
    """An LZ4 payload of random sequences, parseable by construction."""
    out = bytearray()
    for index in range(count + 1):
        literals = rnd.choice(literal_choices)
        match = rnd.choice(match_choices)
        token = (min(literals, 15) << 4) | min(match, 15)
        at = len(out)
        out.append(token)
        if literals >= 15:
            rest = literals - 15
            while rest >= 255:
                out.append(255)
                rest -= 255
            out.append(rest)
        out += bytes(rnd.getrandbits(8) for _ in range(literals))
        if index == count:
            out[at] &= 0xf0
            break
        out += bytes([rnd.getrandbits(8), rnd.getrandbits(8)])
        if match >= 15:
            rest = match - 15
            while rest >= 255:
                out.append(255)
                rest -= 255
            out.append(rest)
    return bytes(out)


def text(rnd, size):
    words = ["object", "store", "tier", "block", "archive", "shard", "pool", "read", "write",
             "the", "a", "of", "and", "to", "in", "is", "for", "on", "with", "data"]
    out = []
    total = 0
    while total < size:
        word = rnd.choice(words)
        out.append(word)
        total += len(word) + 1
    return " ".join(out).encode()[:size]


def deep_code(rnd):
    """A raw block with all 256 symbols whose unlimited code runs deeper than 11."""
    counts = [max(1, int(24000 * 0.55 ** i)) for i in range(256)]
    symbols = list(range(256))
    rnd.shuffle(symbols)
    data = bytearray()
    for symbol, count in zip(symbols, counts):
        data += bytes([symbol]) * count
    data = list(data)
    rnd.shuffle(data)
    return bytes(data)


def from_counts(rnd, counts):
    """A raw block holding symbol x counts[x] times, in random order."""
    data = bytearray()
    for symbol, count in enumerate(counts):
        data += bytes([symbol]) * count
    data = list(data)
    rnd.shuffle(data)
    return bytes(data)


def code_blocks(rnd):
    """Raw blocks whose histograms stress the sort ties, the merge and the length limit."""
    blocks = []
    fib = [1, 1]
    while len(fib) < 22:
        fib.append(fib[-1] + fib[-2])
    for shift in (0, 7, 100):
        counts = [0] * 256
        for index, count in enumerate(fib):
            counts[(index * 37 + shift) % 256] = count
        blocks.append(counts)
    blocks.append([100] * 256)
    blocks.append([1] * 256)
    for used in (2, 3, 5, 100, 255):
        counts = [0] * 256
        for symbol in rnd.sample(range(256), used):
            counts[symbol] = 40
        blocks.append(counts)
    for _ in range(6):
        ratio = rnd.uniform(0.5, 0.8)
        counts = [max(1, int(30000 * ratio ** i)) for i in range(256)]
        rnd.shuffle(counts)
        blocks.append(counts)
    # the longest length limit found by a search over such shapes
    counts = [max(1, int(27016 * 0.5787 ** i)) for i in range(11)] + [1] * 245
    blocks.append(counts)
    for _ in range(6):
        counts = [rnd.choice([0, 0, 1, 2, 3, 50, 51, rnd.randrange(1, 400)]) for _ in range(256)]
        blocks.append(counts)
    return [(1, from_counts(rnd, counts)) for counts in blocks if 1 <= sum(counts) <= 65536]


def case_blocks(case, seed):
    rnd = random.Random(seed)
    blocks = []
    if case == "codes":
        blocks = code_blocks(rnd)
    if case in ("mix", "rate"):
        for index in range(3 if case == "mix" else 4):
            blocks.append((0, lzc.compress(gen.gen_2to1(65536, seed * 10 + index))))
    if case == "mix":
        blocks.append((1, text(rnd, 20000)))
        blocks.append((1, bytes(rnd.getrandbits(8) for _ in range(3000))))
        blocks.append((1, bytes(10000)))
        blocks.append((1, deep_code(rnd)))
        blocks.append((0, lzc.compress(text(rnd, 50000))))
        good = lzc.compress(gen.gen_2to1(8000, seed))
        blocks.append((0, good[:-1]))
        blocks.append((0, good + b"\x00"))
        blocks.append((0, bytes([0x50, 1, 2])))
        blocks.append((0, bytes([0x00])))
        blocks.append((1, bytes([0x41])))
        blocks.append((0, bytes([0x0f, 0x00, 0x00, 0xff, 0xff])))
        blocks.append((0, lz4_sequences(rnd, 400, [0, 0, 1, 2, 14, 15, 16, 300, 600],
                                        [4, 5, 14, 15, 16, 300, 700])))
        blocks.append((0, lz4_sequences(rnd, 6000, [0], [4, 20])))
        blocks.append((0, lz4_sequences(rnd, 100, [15, 270, 510, 1000], [15, 270, 600])))
        blocks.append((0, lz4_sequences(rnd, 0, [65000], [4])))
    return blocks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=["mix", "rate", "codes"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    blocks = case_blocks(args.case, args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "blocks.txt"), "w") as bfile, \
            open(os.path.join(args.out, "expect.txt"), "w") as efile, \
            open(os.path.join(args.out, "classes.txt"), "w") as cfile:
        bfile.write(f"{len(blocks)}\n")
        for raw, form in blocks:
            assert 1 <= len(form) <= 65536
            bfile.write(f"{raw} {len(form)}\n")
            for at in range(0, len(form), 32):
                word = form[at:at + 32]
                bfile.write(word[::-1].hex().rjust(64, "0") + "\n")
            result = expect(form, raw)
            classes = result["classes"] or [archive.LITERAL] * len(form)
            for at in range(0, len(form), 32):
                mask = sum(1 << i for i, cls in enumerate(classes[at:at + 32])
                           if cls == archive.SEQUENCE)
                cfile.write(f"{mask:08x}\n")
            efile.write(f"{result['parse']} {result['keep']} {result['lit']} {result['seq']} "
                        f"{result['plen']} "
                        + " ".join(str(v) for v in result["slen"]) + "\n")
            for table in result["tables"]:
                for length, code in table:
                    efile.write(f"{length} {code}\n")
            print(f"block {len(form)} raw {raw} parse {result['parse']} keep {result['keep']} "
                  f"plen {result['plen']}")


if __name__ == "__main__":
    main()
