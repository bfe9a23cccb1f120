#!/usr/bin/env python3
"""Writes the memory image, register program, steps and expected results of a random case."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests", "cases"))

from enmodel.check import check_object, check_stripes  # noqa: E402
from enmodel.device import OP_GET, OP_PUT  # noqa: E402
from enmodel.stripe import UNIT_BYTES, shard_lengths  # noqa: E402
from enmodel.tier import STATUS_NAMES  # noqa: E402
from random_cases import CASES  # noqa: E402


def verify(case):
    """Every OK PUT decodes and satisfies the code, and every OK GET returns its original."""
    mem = case.dev.mem
    corrupted = getattr(case, "corrupted", set())
    for done in case.dev.completions:
        if done.status != 0:
            continue
        if done.opcode == OP_GET:
            if done.source != case.originals.get(done.record):
                raise AssertionError(f"GET of record {done.record:#x} returns other bytes")
            continue
        if done.opcode != OP_PUT:
            continue
        check_object(done.obj, done.source)
        if done.record in corrupted:
            continue
        p = done.placement
        unit = UNIT_BYTES[p.unit]
        lengths = shard_lengths(done.clen, p.k, unit)
        lengths += [lengths[0]] * p.m
        shards = [mem.read(handle, length) for handle, length in zip(done.handles, lengths)]
        check_stripes(done.obj, shards, done.crcs, p.k, p.m, unit,
                      case.dev.profiles[p.profile].matrix())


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
        name = STATUS_NAMES[done.status]
        counts[name] = counts.get(name, 0) + 1
    summary = " ".join(f"{name}={count}" for name, count in sorted(counts.items()))
    print(f"{options.case}: {len(completions)} completions ({summary}) in {options.out}")
    invalid = counts.get("INVALID", 0)
    if 20 * invalid >= len(completions):
        print(f"{invalid} of {len(completions)} completions are INVALID, one in twenty or more",
              file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
