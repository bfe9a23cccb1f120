#!/usr/bin/env python3
"""Write CRC32C update vectors for the en_crc32c testbenches.

Each line holds crc_in, data, bytes and the expected crc_out, all in hex except bytes. The CRC
register is raw, so the library's finalised value is converted on both sides.
"""
import argparse
import random

import crc32c

MASK = 0xFFFFFFFF


def update(raw, chunk):
    return crc32c.crc32c(chunk, value=raw ^ MASK) ^ MASK


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bytes", type=int, required=True)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    width = options.bytes
    rng = random.Random(options.seed)
    vectors = []

    def add(raw, word, count):
        chunk = word[:count]
        vectors.append((raw, word, count, update(raw, chunk)))

    # check string split into words
    message = b"123456789"
    raw = MASK
    for start in range(0, len(message), width):
        chunk = message[start:start + width]
        word = chunk + bytes(rng.getrandbits(8) for _ in range(width - len(chunk)))
        add(raw, word, len(chunk))
        raw = update(raw, chunk)
    assert raw ^ MASK == 0xE3069283

    # every length with zero, ones and random words
    for count in range(width + 1):
        add(MASK, bytes(width), count)
        add(0, bytes([0xFF] * width), count)
        add(rng.getrandbits(32), bytes(rng.getrandbits(8) for _ in range(width)), count)

    # random chained message
    raw = MASK
    for _ in range(options.count):
        count = rng.randint(0, width)
        word = bytes(rng.getrandbits(8) for _ in range(width))
        add(raw, word, count)
        raw = update(raw, word[:count])

    with open(options.out, "w") as handle:
        for raw, word, count, expect in vectors:
            handle.write(f"{raw:08x} {int.from_bytes(word, 'little'):0{2 * width}x} {count} {expect:08x}\n")


if __name__ == "__main__":
    main()
