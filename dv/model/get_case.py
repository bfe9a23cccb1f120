#!/usr/bin/env python3
"""Writes the memory image, register program, steps and expected results of a read-path case."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests", "cases"))

from enmodel.device import OP_GET  # noqa: E402
from enmodel.tier import STATUS_NAMES  # noqa: E402
from get_cases import CASES  # noqa: E402
from lrc_cases import CASES as LRC_CASES  # noqa: E402
from put_case import verify as verify_puts  # noqa: E402


def verify(case):
    """Every OK GET returns the bytes its object was made from."""
    verify_puts(case)
    for done in case.dev.completions:
        if done.opcode != OP_GET or done.status != 0:
            continue
        original = case.originals.get(done.record)
        if original is None:
            raise AssertionError(f"GET of record {done.record:#x}: no original bytes")
        if done.source != original:
            raise AssertionError(f"GET of record {done.record:#x} returns other bytes")


CASES = {**CASES, **LRC_CASES}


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
