#!/usr/bin/env python3
"""Cycle budget of en_hfc and en_hfd on 2:1 blocks, from the model's own block figures."""

import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from enmodel import archive  # noqa: E402
from enmodel.block import compress_object, parse_object  # noqa: E402
from enmodel.gen import gen_2to1  # noqa: E402

OBJECT_BYTES = 1 << 20
BLOCK_BYTES = 65536
FILL_BYTES = 16
ENCODE_BYTES = 8
DRAIN_BYTES = 32
HFD_FILL_BYTES = 32
LZD_BYTES = 15
LZD_ENGINES = 2
TABLE_WORDS = 8
PUT_TARGET = 14.0
SOURCE_TARGET = 8.0
GET_TARGET = 12.0


def put_cycles(blocks):
    """en_hfc pipeline over one object: two block buffers and two output buffers."""
    hist_free = 0
    enc_end = [0, 0]
    drain_end = [0, 0]
    for i, b in enumerate(blocks):
        fill_start = max(hist_free, enc_end[i % 2])
        hist_free = fill_start + b["fill"] + b["build"]
        enc_start = max(hist_free, enc_end[(i - 1) % 2], drain_end[i % 2])
        enc_end[i % 2] = enc_start + b["encode"]
        drain_start = max(enc_end[i % 2], drain_end[(i - 1) % 2])
        drain_end[i % 2] = drain_start + b["drain"]
    return max(drain_end)


def get_cycles(blocks):
    """en_hfd over one object feeding two decompressors that take blocks in turn."""
    fill_end = [0, 0]
    decode_end = 0
    lzd_end = [0] * LZD_ENGINES
    for i, b in enumerate(blocks):
        fill_start = max(fill_end[(i - 1) % 2], decode_end if i >= 2 else 0)
        fill_end[i % 2] = fill_start + b["hfd_fill"] + TABLE_WORDS
        decode_start = max(fill_end[i % 2], decode_end)
        decode_end = decode_start + b["decode"]
        engine = i % LZD_ENGINES
        lzd_start = max(decode_start, lzd_end[engine])
        lzd_end[engine] = max(lzd_start + math.ceil(BLOCK_BYTES / LZD_BYTES), decode_end)
    return max(lzd_end)


def main():
    obj = compress_object(gen_2to1(OBJECT_BYTES, 1))
    blocks = [archive.stage_cycles(archive.make_header(b["slen"], False, b["raw"], b["crc"]),
                                   b["payload"], FILL_BYTES, ENCODE_BYTES, DRAIN_BYTES,
                                   HFD_FILL_BYTES) for b in parse_object(obj)]

    print(f"{'block':>5} {'source':>6} {'archive':>7} {'lit':>5} {'fill':>5} {'build':>5} "
          f"{'encode':>6} {'drain':>5} {'steady':>6} {'decode':>6} {'hfd B/c':>7}")
    for i, b in enumerate(blocks):
        steady = max(b["fill"] + b["build"], b["encode"], b["drain"])
        print(f"{i:>5} {b['source']:>6} {b['plen']:>7} {100 * b['literal_share']:>4.0f}% "
              f"{b['fill']:>5} {b['build']:>5} {b['encode']:>6} {b['drain']:>5} {steady:>6} "
              f"{b['decode']:>6} {b['source'] / b['decode']:>7.2f}")

    source = sum(b["source"] for b in blocks)
    encode_rate = source / sum(max(b["fill"] + b["build"], b["encode"], b["drain"])
                               for b in blocks)
    decode_rate = source / sum(b["decode"] for b in blocks)
    put = put_cycles(blocks)
    get = get_cycles(blocks)
    put_rate = OBJECT_BYTES / put
    get_rate = OBJECT_BYTES / get
    rows = [
        ("en_hfc steady state, source B/cycle", encode_rate, SOURCE_TARGET),
        ("en_hfc 1 MiB PUT, input B/cycle", put_rate, PUT_TARGET),
        ("en_hfd decode, source B/cycle", decode_rate, SOURCE_TARGET),
        ("archive degraded GET, output B/cycle", get_rate, GET_TARGET),
    ]
    print()
    print(f"PUT of one object: {put} cycles, GET of one object: {get} cycles")
    print(f"{'figure':<40} {'value':>7} {'target':>7}")
    failed = 0
    for name, value, target in rows:
        verdict = "pass" if value >= target else "FAIL"
        failed += value < target
        print(f"{name:<40} {value:>7.3f} {target:>7.1f}  {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
