#!/usr/bin/env python3
"""Compressed size of the corpus against the lz4 library, in 64 KiB blocks, and the archive tier
against the LZ4 tier."""

import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lz4.block  # noqa: E402

from enmodel import archive  # noqa: E402
from enmodel.block import HEADER_BYTES, encode_block, split_blocks  # noqa: E402
from enmodel.gen import corpus_parts  # noqa: E402
from enmodel.lzc import compress  # noqa: E402

LIMIT = 108.0
ARCHIVE_LIMIT = 80.0
ARCHIVE_PARTS = ("logs", "json", "sorted", "column")


def main():
    start = time.time()
    print("model: 8-byte block header plus payload, the payload raw when the LZ4 block is not "
          "shorter than the block")
    print("lz4:   lz4.block.compress(block, store_size=False), no header, no raw rule")
    print(f"{'part':<8} {'blocks':>6} {'input':>9} {'model':>9} {'lz4':>9} {'model/lz4':>9}")
    total_input = total_model = total_lz4 = 0
    lz4_tier = []
    for name, data in corpus_parts():
        blocks = split_blocks(data)
        stored = [encode_block(b, compress) for b in blocks]
        lz4_tier.append((name, stored))
        model = sum(len(b) for b in stored)
        reference = sum(len(lz4.block.compress(b, store_size=False)) for b in blocks)
        print(f"{name:<8} {len(blocks):>6} {len(data):>9} {model:>9} {reference:>9} "
              f"{100 * model / reference:>8.1f}%")
        total_input += len(data)
        total_model += model
        total_lz4 += reference
    percent = 100 * total_model / total_lz4
    print(f"{'total':<8} {total_input // 65536:>6} {total_input:>9} {total_model:>9} "
          f"{total_lz4:>9} {percent:>8.1f}%")
    headers = HEADER_BYTES * (total_input // 65536)
    print(f"model without headers: {total_model - headers} bytes, "
          f"{100 * (total_model - headers) / total_lz4:.1f}%")
    verdict = "PASS" if percent <= LIMIT else "FAIL"
    print(f"ratio {percent:.2f}% of lz4, limit {LIMIT:.0f}%: {verdict}")
    print()
    archive_ok = archive_ratio(lz4_tier)
    print(f"({time.time() - start:.0f} s)")
    return 0 if percent <= LIMIT and archive_ok else 1


def archive_ratio(lz4_tier):
    print("archive tier: stored object of the archive format against the LZ4 tier, headers "
          "included")
    print(f"{'part':<8} {'blocks':>6} {'coded':>6} {'lz4 tier':>9} {'archive':>9} {'ratio':>7} "
          f"{'descr':>7} {'literal':>8} {'sequence':>8}")
    summed_lz4 = summed_archive = 0
    larger = 0
    for name, stored in lz4_tier:
        lz4_size = archive_size = coded = 0
        descriptor = literal = sequence = 0
        for source in stored:
            out = archive.encode_block(source[:HEADER_BYTES], source[HEADER_BYTES:])
            lz4_size += len(source)
            archive_size += len(out)
            larger += len(out) > len(source)
            if not archive.header_fields(out)[1]:
                continue
            coded += 1
            descriptor += archive.DESC_BYTES
            sizes = archive.stream_bytes(out[HEADER_BYTES:])
            literal += sum(sizes[:archive.LIT_STREAMS])
            sequence += sum(sizes[archive.LIT_STREAMS:])
        if name in ARCHIVE_PARTS:
            summed_lz4 += lz4_size
            summed_archive += archive_size
        print(f"{name:<8} {len(stored):>6} {coded:>6} {lz4_size:>9} {archive_size:>9} "
              f"{100 * archive_size / lz4_size:>6.1f}% {descriptor:>7} {literal:>8} "
              f"{sequence:>8}")
    percent = 100 * summed_archive / summed_lz4
    ok = percent <= ARCHIVE_LIMIT and larger == 0
    print(f"archive {percent:.2f}% of the LZ4 tier over {', '.join(ARCHIVE_PARTS)}, limit "
          f"{ARCHIVE_LIMIT:.0f}%; {larger} blocks larger than their LZ4-tier form: "
          f"{'PASS' if ok else 'FAIL'}")
    return ok


if __name__ == "__main__":
    sys.exit(main())
