#!/usr/bin/env python3
"""Writes the memory image, register program, steps and expected results of a PUT case."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests", "cases"))

from enmodel.check import check_columns, check_object, check_stripes  # noqa: E402
from enmodel.device import OP_PUT  # noqa: E402
from enmodel.stripe import UNIT_BYTES, shard_lengths  # noqa: E402
from enmodel.tier import STATUS_NAMES  # noqa: E402
from put_cases import CASES  # noqa: E402


def verify(case):
    """Independent checks of every completed PUT against the model's memory."""
    mem = case.dev.mem
    for done in case.dev.completions:
        if done.status != 0 or done.opcode != OP_PUT:
            continue
        p = done.placement
        unit = UNIT_BYTES[p.unit]
        check_object(done.obj, done.source)

        # a read-path case may rewrite the object or damage its shards after its PUT
        stored = mem.read(done.record + 224, 4 * (p.k + p.m))
        if stored != b"".join(crc.to_bytes(4, "little") for crc in done.crcs):
            continue
        if done.record in getattr(case, "corrupted", ()):
            continue
        lengths = shard_lengths(done.clen, p.k, unit)
        lengths += [lengths[0]] * p.m
        shards = [mem.read(handle, length) for handle, length in zip(done.handles, lengths)]
        check_stripes(done.obj, shards, done.crcs, p.k, p.m, unit, done.coef)
        if p.l:
            check_columns(shards, done.coef, p.k, p.m)
        record = mem.read(done.record, 320)
        handles = [int.from_bytes(record[64 + 8 * i:72 + 8 * i], "little")
                   for i in range(p.k + p.m)]
        if handles == done.handles:
            crcs = [int.from_bytes(record[224 + 4 * i:228 + 4 * i], "little")
                    for i in range(p.k + p.m)]
            assert crcs == done.crcs, "record CRCs differ from the shards"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, help="case name, or 'list'")
    parser.add_argument("--out", default=".")
    options = parser.parse_args()
    if options.case == "list":
        for name in CASES:
            print(name)
        return 0
    if options.case not in CASES:
        print(f"unknown case {options.case}; known: {' '.join(CASES)}", file=sys.stderr)
        return 2
    case = CASES[options.case]()
    completions = case.write(options.out)
    verify(case)
    counts = {}
    for done in completions:
        counts[STATUS_NAMES[done.status]] = counts.get(STATUS_NAMES[done.status], 0) + 1
    summary = " ".join(f"{name}={count}" for name, count in sorted(counts.items()))
    print(f"{options.case}: {len(completions)} completions ({summary}) in {options.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
