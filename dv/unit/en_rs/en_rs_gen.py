#!/usr/bin/env python3
"""Stimulus and expected parity for the en_rs testbench, computed with galois."""
import os
import random
import sys

import galois
import numpy as np

# plain Python for the prime field, which galois would otherwise compile with numba in every run
galois.GF(2, compile="python-calculate")
GF = galois.GF(2**8, irreducible_poly=0x11D)
PROFILES = 8
ROWS = 4
LANES = 32
UNIT_WORDS = (128, 256, 512)


def cauchy(k, rows, rng):
    points = rng.sample(range(256), rows + k)
    xs, ys = points[:rows], points[rows:]
    matrix = np.zeros((rows, 16), dtype=np.uint8)
    for r in range(rows):
        for j in range(k):
            matrix[r, j] = int(GF(1) / (GF(xs[r]) + GF(ys[j])))
    return matrix


def word_hex(data):
    return int.from_bytes(bytes(data), "little")


def main():
    build = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    stripes = int(sys.argv[3]) if len(sys.argv) > 3 else 40
    rng = random.Random(seed)
    nrng = np.random.default_rng(seed)

    # profiles: k over the whole range, m from 0 to 4
    ks = [1, 16, 4, 8, 12, 2, 16, 3]
    ms = [4, 4, 2, 3, 1, 4, 1, 0]
    matrices = [cauchy(ks[p], ROWS, rng) for p in range(PROFILES)]

    regs = []
    for p in range(PROFILES):
        base = 0x4000 + 0x100 * p
        regs.append((base, ks[p] | (ms[p] << 8)))
        for r in range(ROWS):
            for q in range(4):
                word = 0
                for b in range(4):
                    word |= int(matrices[p][r, 4 * q + b]) << (8 * b)
                regs.append((base + 0x40 + 16 * r + 4 * q, word))

    inputs = []
    expect = []
    for s in range(stripes):
        p = rng.randrange(PROFILES)
        k, m = ks[p], ms[p]
        unit = UNIT_WORDS[s % 3] if s < 6 else rng.choice(UNIT_WORDS)
        shape = rng.random()
        if shape < 0.4:
            lengths = [unit] * k
        elif shape < 0.6:
            lengths = [2 * rng.randrange(1, unit // 2 + 1)]
        else:
            cols = rng.randrange(1, k + 1)
            first = 2 * rng.randrange(1, unit // 2 + 1)
            lengths = [first] + [2 * rng.randrange(1, first // 2 + 1) for _ in range(cols - 1)]
        if s < 3:
            lengths = [2] if s == 0 else [unit] * k
        words0 = lengths[0]
        data = [nrng.integers(0, 256, size=(n, LANES), dtype=np.uint8) for n in lengths]
        total = sum(lengths)
        index = 0
        for j, n in enumerate(lengths):
            for w in range(n):
                index += 1
                last = index == total
                value = word_hex(data[j][w])
                value |= j << 256
                value |= w << 260
                value |= p << 269
                value |= m << 272
                value |= int(last) << 275
                value |= (words0 if last else 0) << 276
                inputs.append(value)
        matrix = GF(matrices[p])
        for r in range(m):
            acc = GF(np.zeros((words0, LANES), dtype=np.uint8))
            for j, n in enumerate(lengths):
                column = np.zeros((words0, LANES), dtype=np.uint8)
                column[:n] = data[j]
                acc += matrix[r, j] * GF(column)
            for w in range(words0):
                value = word_hex(np.array(acc[w], dtype=np.uint8))
                value |= r << 256
                value |= int(w == words0 - 1) << 258
                expect.append(value)

    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "rs_regs.hex"), "w") as handle:
        for addr, data in regs:
            handle.write(f"{addr:04x}{data:08x}\n")
    with open(os.path.join(build, "rs_in.hex"), "w") as handle:
        for value in inputs:
            handle.write(f"{value:072x}\n")
    with open(os.path.join(build, "rs_exp.hex"), "w") as handle:
        for value in expect:
            handle.write(f"{value:065x}\n")
    with open(os.path.join(build, "rs_count.hex"), "w") as handle:
        handle.write(f"{len(regs):08x}\n{len(inputs):08x}\n{len(expect):08x}\n")


if __name__ == "__main__":
    main()
