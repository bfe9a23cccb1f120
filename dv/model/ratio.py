#!/usr/bin/env python3
"""Compressed size of the corpus against the lz4 library, in 64 KiB blocks."""

import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lz4.block  # noqa: E402

from enmodel.block import HEADER_BYTES, encode_block, split_blocks  # noqa: E402
from enmodel.gen import corpus_parts  # noqa: E402
from enmodel.lzc import compress  # noqa: E402

LIMIT = 108.0


def main():
    start = time.time()
    print("model: 8-byte block header plus payload, the payload raw when the LZ4 block is not "
          "shorter than the block")
    print("lz4:   lz4.block.compress(block, store_size=False), no header, no raw rule")
    print(f"{'part':<8} {'blocks':>6} {'input':>9} {'model':>9} {'lz4':>9} {'model/lz4':>9}")
    total_input = total_model = total_lz4 = 0
    for name, data in corpus_parts():
        blocks = split_blocks(data)
        model = sum(len(encode_block(b, compress)) for b in blocks)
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
    print(f"ratio {percent:.2f}% of lz4, limit {LIMIT:.0f}%: {verdict} "
          f"({time.time() - start:.0f} s)")
    return 0 if percent <= LIMIT else 1


if __name__ == "__main__":
    sys.exit(main())
