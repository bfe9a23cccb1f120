#!/usr/bin/env python3
"""Writes the cases of the repair plan unit (en_get_plan) with their expected results.

``python3 dv/model/plan_case.py --out DIR [--seed N]`` writes DIR/plan.txt. Each case is one
line of eleven hexadecimal fields without a prefix, separated by single spaces::

    K M L S0 S1 S2 S3 ERASED U ROWS SURVIVORS

========= ====== ==================================================================
Field     Digits Value
========= ====== ==================================================================
K         2      plan_k, 1 to 16
M         1      plan_m, 0 to 4
L         1      plan_l, 0 to M
S0 to S3  4      support of parity row 0 to 3 (plan_support bits 16r+15:16r), bits
                 at or above K clear; rows at or above M may hold any such value
ERASED    5      plan_erased, no bit at or above K + M
U         1      expected res_unrecoverable
ROWS      1      expected res_rows, 0 when U is 1
SURVIVORS 5      expected res_survivors, 0 when U is 1
========= ====== ==================================================================

The last line is ``end N`` with N, in decimal, the number of case lines above it. The cases
come in this order:

1. LRC(12,2,2) of the test profile, every pattern of one to four erasures (2,516).
2. Cauchy RS(8,4) and RS(12,4) with l = 0, every pattern of up to four erasures, the empty
   one included (794 and 2,517).
3. k = 12, m = 4 with rows shaped as LRC(12,2,2) but l = 0 and l = 1, so global rows whose
   support misses the shards left over, every pattern of one to four erasures (2 x 2,516).
4. RS(16,4) rewritten as LRC(12,2,2) with columns 12 to 15 left as they were and the supports
   masked below k, every pattern of one and two erasures (136).
5. 400 random profiles (k 1 to 16, m 0 to 4, l 0 to m) with random, sparse, full, empty and
   grouped supports, four random patterns of 0 to m + 1 erasures each.
"""

import argparse
import itertools
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from enmodel import gen, lrc, stripe  # noqa: E402


def patterns(shards, fewest, most):
    for count in range(fewest, most + 1):
        for chosen in itertools.combinations(range(shards), count):
            yield sum(1 << index for index in chosen)


def line(k, m, l, support, erased):
    result = lrc.plan(k, m, l, support[:m], erased)
    unrecoverable = int(result["outcome"] == lrc.UNRECOVERABLE)
    rows = " ".join(f"{value:04x}" for value in support)
    return (f"{k:02x} {m:x} {l:x} {rows} {erased:05x} {unrecoverable:x} {result['rows']:x} "
            f"{result['survivors']:05x}"), unrecoverable


def random_support(rng, k):
    full = (1 << k) - 1
    style = rng.below(5)
    if style == 0:
        return full
    if style == 1:
        return 0
    if style == 2:
        return 1 << rng.below(k) | 1 << rng.below(k)
    if style == 3:
        start = rng.below(k)
        return full & ~((1 << start) - 1) & ((1 << rng.between(start + 1, k)) - 1)
    return rng.next64() & full


def random_cases(rng, profiles, per_profile):
    for _ in range(profiles):
        k = rng.between(1, 16)
        m = rng.between(0, 4)
        l = rng.between(0, m)
        support = [random_support(rng, k) for _ in range(4)]
        for _ in range(per_profile):
            shards = list(range(k + m))
            erased = 0
            for _ in range(min(rng.between(0, m + 1), len(shards))):
                erased |= 1 << shards.pop(rng.below(len(shards)))
            yield k, m, l, support, erased


def groups(seed):
    lrc_rows = lrc.supports(lrc.lrc_matrix(12, 4, 2), 12)
    yield "lrc", [(12, 4, 2, lrc_rows, erased) for erased in patterns(16, 1, 4)]
    for k in (8, 12):
        full = [(1 << k) - 1] * 4
        yield f"rs{k}4", [(k, 4, 0, full, erased) for erased in patterns(k + 4, 0, 4)]
    yield "lr1", [(12, 4, l, lrc_rows, erased) for l in (0, 1) for erased in patterns(16, 1, 4)]
    rewritten = [row + [stripe.gf_inv((16 + r) ^ j) for j in range(12, 16)]
                 for r, row in enumerate(lrc.lrc_matrix(12, 4, 2))]
    yield "lr2", [(12, 4, 2, lrc.supports(rewritten, 12), erased)
                  for erased in patterns(16, 1, 2)]
    yield "random", list(random_cases(gen.Rng(seed), 400, 4))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    lines = []
    for name, cases in groups(options.seed):
        unrecoverable = 0
        for case in cases:
            text, failed = line(*case)
            lines.append(text)
            unrecoverable += failed
        print(f"{name}: {len(cases)} cases, {unrecoverable} unrecoverable")
    path = os.path.join(options.out, "plan.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines + [f"end {len(lines)}"]) + "\n")
    print(f"{len(lines)} cases in {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
