#!/usr/bin/env python3
"""Write en_lzc blocks that leave two pending write buffer rows on one history macro."""
# covers: REQ-LZC-001 REQ-LZC-010
import argparse
import os
import random
import struct

MACROS = 8
ROW_BYTES = 32


def random_bytes(rnd, size):
    return bytes(rnd.getrandbits(8) for _ in range(size))


def nonzero_bytes(rnd, size):
    return bytes(rnd.randrange(1, 256) for _ in range(size))


def macro_block(rnd, macro):
    # 128 records of 256 bytes, each with a short string at row 8r + macro, so a later list of
    # those strings reads one macro for many windows while the buffer rows pass through it
    strings = [nonzero_bytes(rnd, 8) for _ in range(128)]
    records = bytearray(128 * 256)
    for index, string in enumerate(strings):
        place = 256 * index + ROW_BYTES * macro + 8
        records[place:place + 8] = string
    listing = bytearray()
    for string in strings:
        listing += string[:4] + nonzero_bytes(rnd, 4)
    block = bytes(records) + bytes(listing) + bytes(listing) + nonzero_bytes(rnd, 200)
    return block + bytes(65536 - len(block))


def key_list(rnd, size, at):
    # 64 records of 256 bytes with a unique key at bytes at to at + 7, then a list of those keys
    keys = [rnd.getrandbits(64).to_bytes(8, "little") for _ in range(64)]
    fill = random_bytes(rnd, 256)
    out = bytearray()
    for key in keys:
        out += fill[:at] + key + fill[at + 8:]
    out += b"".join(keys)
    while len(out) < size:
        out += keys[rnd.randrange(64)]
    return bytes(out[:size])


def case_blocks(name):
    # a random first block leaves history contents that differ from the second block's rows
    if name == "macro":
        rnd = random.Random(5)
        first = bytes(rnd.getrandbits(8) for _ in range(65536))
        return [first, macro_block(rnd, 3)]
    if name == "key8":
        rnd = random.Random(4)
        first = random_bytes(rnd, 65536)
        return [first, key_list(rnd, 65536, 8)]
    raise SystemExit("unknown case " + name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    blocks = case_blocks(options.case)
    os.makedirs(options.out, exist_ok=True)
    with open(os.path.join(options.out, "blocks.bin"), "wb") as handle:
        for block in blocks:
            handle.write(struct.pack("<I", len(block)) + block)
    with open(os.path.join(options.out, "blocks.txt"), "w") as handle:
        handle.write("%d\n" % len(blocks))
        for block in blocks:
            handle.write("%d\n" % len(block))
            for start in range(0, len(block), 64):
                beat = block[start:start + 64]
                handle.write(beat[::-1].hex().rjust(128, "0") + "\n")


if __name__ == "__main__":
    main()
