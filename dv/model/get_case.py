#!/usr/bin/env python3
"""Writes the memory image, register program, steps and expected results of a read-path case."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests", "cases"))

from enmodel.case import Table  # noqa: E402
from enmodel.device import OP_GET, OP_PUT, REC_BYTES, SQE_BYTES, Command  # noqa: E402
from enmodel.readpath import Record  # noqa: E402
from enmodel.tier import ST_DMA_ERROR, ST_INVALID, ST_UNRECOVERABLE, STATUS_NAMES  # noqa: E402
from get_cases import CASES, PHASE_A_COUNTED  # noqa: E402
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


def phase_a_reads(case):
    """Jobs and bytes of phase A per queue: every unit of the survivor set of each GET whose
    erasure set holds a data shard. Only GETs whose erasures are all named are counted, because
    a shard that fails its CRC can send stripe 0 again after an early pass. A PUT reads nothing
    in phase A, so it is passed over."""
    queues = {}
    for done in case.dev.completions:
        if done.opcode == OP_PUT:
            continue
        if done.opcode != OP_GET:
            raise ValueError(f"queue {done.queue} slot {done.slot}: only GETs are counted")
        if done.status == ST_DMA_ERROR:
            raise ValueError(f"queue {done.queue} slot {done.slot}: a DMA_ERROR GET is not counted")
        jobs, total = queues.setdefault(done.queue, (0, 0))
        if done.status in (ST_INVALID, ST_UNRECOVERABLE):
            continue
        record = Record.unpack(case.dev.mem.read(done.record, REC_BYTES))
        queue = case.dev.queues[done.queue]
        raw = case.dev.mem.read(queue.sq + SQE_BYTES * done.sq_index, SQE_BYTES)
        command = Command.unpack(raw)
        if command.cmd_id != int.from_bytes(done.entry[0:2], "little"):
            raise ValueError(f"queue {done.queue} slot {done.slot}: SQ entry reused, erase unknown")
        named = command.erase & ((1 << (record.k + record.m)) - 1)
        if done.erased != named:
            raise ValueError(f"queue {done.queue} slot {done.slot}: shards failed their CRC")
        if not named & ((1 << record.k) - 1):
            continue
        survivors = done.result >> 32 & 0xFFFFF
        if not survivors:
            raise ValueError(f"queue {done.queue} slot {done.slot}: the model gives no survivors")
        lengths = record.lengths()
        queues[done.queue] = (jobs + 1,
                              total + sum(lengths[i] for i in range(len(lengths))
                                          if survivors >> i & 1))
    return queues


def write_reads(case, directory):
    with Table(directory, "expect_reads.txt") as out:
        for queue, (jobs, total) in sorted(phase_a_reads(case).items()):
            out.write(f"reads {queue} {jobs} {total}\n")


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
    if options.case in PHASE_A_COUNTED:
        write_reads(case, options.out)
    counts = {}
    for done in completions:
        counts[STATUS_NAMES[done.status]] = counts.get(STATUS_NAMES[done.status], 0) + 1
    summary = " ".join(f"{name}={count}" for name, count in sorted(counts.items()))
    print(f"{options.case}: {len(completions)} completions ({summary}) in {options.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
