#!/usr/bin/env python3
"""Check the blocks en_lzc sent against the input, the lz4 library and the reference model."""
# covers: REQ-LZC-001 REQ-LZC-002 REQ-LZC-003 REQ-LZC-005 REQ-LZC-006 REQ-LZC-008 REQ-LZC-009
# covers: REQ-LZC-011 REQ-LZC-014 REQ-LZC-017
import argparse
import os
import struct
import sys

import crc32c
import lz4.block

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import lzc  # noqa: E402


def read_blocks(path):
    blocks = []
    with open(path, "rb") as handle:
        data = handle.read()
    offset = 0
    while offset < len(data):
        if offset + 4 > len(data):
            raise ValueError(f"{path}: cut inside a block length")
        (size,) = struct.unpack_from("<I", data, offset)
        if offset + 4 + size > len(data):
            raise ValueError(f"{path}: cut inside a block")
        blocks.append(data[offset + 4:offset + 4 + size])
        offset += 4 + size
    return blocks


def read_output(path):
    results = []
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    index = 0
    while index < len(lines):
        if len(lines[index]) != 7:
            raise ValueError(f"{path}: line does not parse: {' '.join(lines[index])}")
        job, tag, slen, raw, crc, cycles, stalls = lines[index]
        int(job), int(tag)
        slen = int(slen)
        words = (slen + 31) // 32
        if index + 1 + words > len(lines) or any(len(word) != 1 for word in lines[index + 1:index + 1 + words]):
            raise ValueError(f"{path}: payload of the block at line {index + 1} does not parse")
        payload = b"".join(bytes.fromhex(word[0])[::-1] for word in lines[index + 1:index + 1 + words])
        results.append(dict(slen=slen, raw=int(raw), crc=int(crc, 16), cycles=int(cycles),
                            stalls=int(stalls), payload=payload))
        index += 1 + words
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--max-stalls", type=int, default=-1)
    parser.add_argument("--min-rate", type=float, default=0.0)
    parser.add_argument("--max-overhead", type=int, default=-1)
    options = parser.parse_args()
    try:
        blocks = read_blocks(os.path.join(options.build, "blocks.bin"))
        results = read_output(os.path.join(options.build, "out.txt"))
    except ValueError as error:
        print(f"does not parse: {error}")
        return 1
    errors = 0
    if not blocks:
        print("no blocks expected")
        return 1
    if len(results) != len(blocks):
        print("expected %d blocks, got %d" % (len(blocks), len(results)))
        return 1
    for number, (block, result) in enumerate(zip(blocks, results)):
        size = len(block)
        payload = result["payload"]
        if any(payload[result["slen"]:]):
            print("block %d: bytes past slen are not zero" % number)
            errors += 1
        payload = payload[:result["slen"]]
        model = lzc.compress(block)
        model_raw = len(model) >= size
        if result["crc"] != crc32c.crc32c(block):
            print("block %d: crc %08x, expected %08x" % (number, result["crc"], crc32c.crc32c(block)))
            errors += 1
        if result["raw"]:
            if payload != block:
                print("block %d: raw payload differs from the block" % number)
                errors += 1
        else:
            try:
                decoded = lz4.block.decompress(payload, uncompressed_size=size)
            except lz4.block.LZ4BlockError as error:
                decoded = None
                print("block %d: lz4 decode failed: %s" % (number, error))
            if decoded != block:
                print("block %d: decoded payload differs from the block" % number)
                errors += 1
        if size <= 13 and not result["raw"]:
            print("block %d: %d bytes and not raw" % (number, size))
            errors += 1
        if result["raw"] != model_raw or (not model_raw and payload != model):
            print("block %d: %d bytes raw %d, model %d bytes raw %d" % (
                number, result["slen"], result["raw"], len(model), model_raw))
            errors += 1
        if options.max_stalls >= 0 and result["stalls"] > options.max_stalls:
            print("block %d: %d write buffer stalls, at most %d allowed" % (
                number, result["stalls"], options.max_stalls))
            errors += 1
        if options.max_overhead >= 0:
            bound = (size + 7) // 8 + options.max_overhead + result["stalls"]
            if result["cycles"] > bound:
                print("block %d: %d cycles, at most %d allowed" % (number, result["cycles"], bound))
                errors += 1
            if result["stalls"] > (size + 31) // 32:
                print("block %d: %d write buffer stalls, above one per row" % (number,
                                                                              result["stalls"]))
                errors += 1
        rate = size / max(1, result["cycles"])
        if rate < options.min_rate:
            print("block %d: %.2f bytes per cycle, below %.2f" % (number, rate, options.min_rate))
            errors += 1
        print("block %d: %d bytes -> %d%s, %d cycles (%.2f bytes per cycle), %d stall cycles" % (
            number, size, result["slen"], " raw" if result["raw"] else "", result["cycles"], rate,
            result["stalls"]))
    print("%d errors" % errors)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
