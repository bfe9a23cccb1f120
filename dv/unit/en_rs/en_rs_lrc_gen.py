#!/usr/bin/env python3
"""Stimulus for en_rs_decode_lrc: the stream of en_rs_decode, then rebuilds of the LRC(12,2,2)
test profile from the survivor sets of the repair plan, all checked against galois."""
# covers: REQ-RS-045 REQ-RS-046
import itertools
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import en_rs_dec_gen as dec  # noqa: E402
from enmodel import lrc, stripe  # noqa: E402

PROFILE = 7
K, M, L = 12, 4, 2
SHAPE = (K, M, L)
SUPPORT = [0x03F, 0xFC0, 0xFFF, 0xFFF]
# the rebuilds and singular patterns of every erasure of one to four of the 16 shards
REBUILDS, SINGULAR = 2236, 13


def padded(rows):
    matrix = np.zeros((dec.ROWS, 16), dtype=np.uint8)
    for r, row in enumerate(rows):
        matrix[r, :len(row)] = row
    return matrix


def plan(st, erased):
    """Survivor set of the repair plan, from the supports of the profile's current matrix."""
    support = lrc.supports(st.matrices[PROFILE].tolist(), K)
    assert support == SUPPORT, [hex(s) for s in support]
    result = lrc.plan(K, M, L, support, sum(1 << s for s in erased))
    assert result["outcome"] == lrc.OK, erased
    return lrc.bits(result["survivors"]), lrc.bits(result["rows"])


def first_pivot_zero(st, erased, rows):
    lost = [j for j in erased if j < K]
    return st.matrices[PROFILE][rows[0], lost[0]] == 0


def rebuild(st, erased, kind, **options):
    surv, _ = plan(st, erased)
    return st.rebuild(PROFILE, list(erased), kind, surv=surv, **options)


def rewritten(st):
    """RS(16,4), then LRC(12,2,2) written over columns 0 to 11 only."""
    rs = padded(stripe.cauchy(16, M))
    st.rewrite(PROFILE, rs, shape=(16, M, 0))
    assert st.rebuild(PROFILE, [3], "short", barrier=True) == dec.MISS

    matrix = padded(lrc.lrc_matrix(K, M, L))
    matrix[:, 12:] = rs[:, 12:]
    assert list(matrix[0, 12:]) == [0xa0, 0x83, 0x4b, 0x2a]
    st.rewrite(PROFILE, matrix, shape=SHAPE, keep={(r, 3) for r in range(M)})
    assert plan(st, [3])[0] == [0, 1, 2, 4, 5, 12]
    assert rebuild(st, [3], "short", barrier=True) == dec.MISS
    assert rebuild(st, [3], "full") == dec.HIT
    assert rebuild(st, [0, 1, 6], "short") == dec.MISS


def named(st):
    """One lost shard from its local group, zero first pivots and the singular pattern."""
    st.rewrite(PROFILE, padded(lrc.lrc_matrix(K, M, L)), shape=SHAPE)
    assert len(plan(st, [3])[0]) == 6
    assert rebuild(st, [3], "full", barrier=True) == dec.MISS
    assert rebuild(st, [3], "short") == dec.HIT
    assert rebuild(st, [8], "short") == dec.MISS

    # local row 1 repairs shard 6 and the global rows solve shards 0 and 1, so row 1 of the
    # system in index order is [0, 0, 1]
    surv, rows = plan(st, [0, 1, 6])
    assert rows == [1, 2, 3] and first_pivot_zero(st, [0, 1, 6], rows)
    assert rebuild(st, [0, 1, 6], "short") == dec.MISS
    assert rebuild(st, [0, 1, 6], "full") == dec.HIT

    # more zero first pivots: data and parity lost together, and four data shards
    for erased in ([0, 6, 12], [0, 7, 12, 14], [0, 1, 8], [0, 1, 9, 12], [1, 7, 9, 12]):
        surv, rows = plan(st, erased)
        assert first_pivot_zero(st, erased, rows), erased
        assert rebuild(st, erased, "short") == dec.MISS

    # singular: every row is chosen and the system has no inverse, so the words are zero and
    # nothing is cached
    before = st.counts["singular"]
    assert rebuild(st, [0, 1, 6, 7], "short") == dec.MISS
    assert rebuild(st, [0, 1, 6, 7], "full") == dec.MISS
    assert st.counts["singular"] == before + 2


def every_pattern(st):
    """Every erasure of one to four shards whose plan rebuilds data, two words per unit."""
    rebuilds = singular = 0
    for count in range(1, 5):
        for erased in itertools.combinations(range(K + M), count):
            mask = sum(1 << s for s in erased)
            result = lrc.plan(K, M, L, SUPPORT, mask)
            if result["outcome"] != lrc.OK or not mask & ((1 << K) - 1):
                continue
            before = st.counts["singular"]
            st.rebuild(PROFILE, list(erased), "full", surv=lrc.bits(result["survivors"]),
                       words=2)
            singular += st.counts["singular"] - before
            rebuilds += 1
    assert (rebuilds - singular, singular) == (REBUILDS, SINGULAR), (rebuilds, singular)


def main():
    build = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    stripes = int(sys.argv[3]) if len(sys.argv) > 3 else 40
    st = dec.Stream(seed)
    reset_at = dec.stream(st, stripes)
    rewritten(st)
    named(st)
    every_pattern(st)
    dec.write(st, build, stripes, reset_at)


if __name__ == "__main__":
    main()
