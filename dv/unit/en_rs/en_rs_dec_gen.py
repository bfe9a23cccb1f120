#!/usr/bin/env python3
"""Stimulus and expected results for the en_rs decoder testbench, computed with galois."""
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
ENC_PROFILES = 6
CACHE_ENTRIES = 4
HIT, MISS, NONE = 0, 1, 2


def cauchy(k, rng):
    points = rng.sample(range(256), ROWS + k)
    xs, ys = points[:ROWS], points[ROWS:]
    matrix = np.zeros((ROWS, 16), dtype=np.uint8)
    for r in range(ROWS):
        for j in range(k):
            matrix[r, j] = int(GF(1) / (GF(xs[r]) + GF(ys[j])))
    return matrix


def profile_writes(p, k, m, matrix, l=0, keep=()):
    """CFG and the sixteen COEF words. A word (r, q) in keep is left as it was: its entry has
    address 0, which the testbench skips."""
    base = 0x4000 + 0x100 * p
    writes = [(base, k | (m << 8) | (l << 16))]
    for r in range(ROWS):
        for q in range(4):
            word = 0
            for b in range(4):
                word |= int(matrix[r, 4 * q + b]) << (8 * b)
            writes.append((0, 0) if (r, q) in keep else (base + 0x40 + 16 * r + 4 * q, word))
    return writes


def word_hex(row):
    return int.from_bytes(bytes(np.array(row, dtype=np.uint8)), "little")


class Cache:
    """Four inverses, the first free entry or else the oldest one replaced."""

    def __init__(self):
        self.valid = [False] * CACHE_ENTRIES
        self.key = [None] * CACHE_ENTRIES
        self.age = list(range(CACHE_ENTRIES))

    def lookup(self, key):
        for i in range(CACHE_ENTRIES):
            if self.valid[i] and self.key[i] == key:
                return HIT
        free = [i for i in range(CACHE_ENTRIES) if not self.valid[i]]
        victim = free[0] if free else self.age.index(CACHE_ENTRIES - 1)
        for i in range(CACHE_ENTRIES):
            if self.age[i] < self.age[victim]:
                self.age[i] += 1
        self.age[victim] = 0
        self.valid[victim] = True
        self.key[victim] = key
        return MISS

    def probe(self, key):
        """A lookup that inserts nothing, as for a singular matrix."""
        for i in range(CACHE_ENTRIES):
            if self.valid[i] and self.key[i] == key:
                return HIT
        return MISS

    def flush(self, profile):
        for i in range(CACHE_ENTRIES):
            if self.valid[i] and self.key[i][0] == profile:
                self.valid[i] = False


class Stream:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.ks = [1, 16, self.rng.randrange(2, 16), self.rng.randrange(2, 16),
                   self.rng.randrange(2, 16), 2, 4, 16]
        self.ms = [4, 4, self.rng.randrange(1, 5), self.rng.randrange(1, 5), 1, 4, 4, 4]
        self.ls = [0] * PROFILES
        self.matrices = [cauchy(self.ks[p], self.rng) for p in range(PROFILES)]
        self.regs = []
        for p in range(PROFILES):
            self.regs += profile_writes(p, self.ks[p], self.ms[p], self.matrices[p])
        self.cache = Cache()
        self.rewrites = []
        self.sweeps = []
        self.cmds = []
        self.dat = []
        self.par = []
        self.chk = []
        self.counts = {"e": set(), "kinds": set(), "all_parity": 0, "bad": 0, "clean": 0,
                       "singular": 0}

    def units(self, k, words, kind):
        lengths = [words] * k
        if kind == "short":
            lengths = [words] + [2 * self.rng.randrange(0, words // 2 + 1) for _ in range(k - 1)]
        data = []
        for n in lengths:
            unit = np.zeros((words, LANES), dtype=np.uint8)
            unit[:n] = self.nrng.integers(0, 256, size=(n, LANES), dtype=np.uint8)
            data.append(unit)
        return data

    def parity(self, p, data):
        k, m = self.ks[p], self.ms[p]
        matrix = GF(self.matrices[p])
        rows = []
        for r in range(m):
            acc = GF(np.zeros(data[0].shape, dtype=np.uint8))
            for j in range(k):
                acc += matrix[r, j] * GF(data[j])
            rows.append(np.array(acc, dtype=np.uint8))
        return rows

    def length(self, kind):
        unit = self.rng.choice(UNIT_WORDS)
        if kind == "full":
            return unit
        return 2 * self.rng.randrange(1, unit // 2)

    def command(self, check, p, erase, surv, expect, barrier, hold=0, singular=False):
        self.cmds.append((check, p, erase, surv, barrier, expect, len(self.dat), len(self.par),
                          len(self.chk), hold, singular))

    def columns(self, shards, words):
        for n, shard in enumerate(shards):
            for w in range(words):
                last = n == len(shards) - 1 and w == words - 1
                value = word_hex(shard[1][w])
                value |= shard[0] << 256
                value |= w << 261
                value |= int(last) << 270
                value |= words << 271
                self.dat.append(value)

    def rebuild(self, p, erased, kind, barrier=False, hold=0, unchecked=False, surv=None,
                words=None):
        """A rebuild from the k lowest shards outside erased, or from the survivor set surv."""
        k, m = self.ks[p], self.ms[p]
        words = self.length(kind) if words is None else words
        data = self.units(k, words, kind)
        parity = self.parity(p, data)
        lost = sorted(j for j in erased if j < k)
        if surv is None:
            surv = [s for s in range(k + m) if s not in erased][:k]
        erase_mask = sum(1 << j for j in lost)
        surv_mask = sum(1 << s for s in surv)

        # the erased block of the parity rows among the survivors, lowest first
        rows = [s - k for s in surv if s >= k][:len(lost)]
        block = GF(self.matrices[p][np.ix_(rows, lost)])
        singular = np.linalg.det(block) == 0
        key = (p, erase_mask, surv_mask)
        expect = self.cache.probe(key) if singular else self.cache.lookup(key)
        self.command(0, p, erase_mask, surv_mask, NONE if hold else expect, barrier, hold,
                     singular)
        self.columns([(s, data[s] if s < k else parity[s - k]) for s in surv], words)

        # a singular stripe is rebuilt as zeros
        for row, j in enumerate(lost):
            for w in range(words):
                word = 0 if singular else word_hex(data[j][w])
                value = word | (row << 256) | (int(w == words - 1) << 258)
                self.par.append(value | (int(unchecked) << 259))
        self.counts["singular"] += int(singular)
        self.counts["e"].add(len(lost))
        self.counts["kinds"].add(kind)
        if all(s >= k for s in surv):
            self.counts["all_parity"] += 1
        return expect

    def check(self, p, kind, corrupt):
        k, m = self.ks[p], self.ms[p]
        words = self.length(kind)
        data = self.units(k, words, kind)
        parity = self.parity(p, data)
        shards = [d.copy() for d in data] + [r.copy() for r in parity]
        if corrupt is not None:
            w = self.rng.randrange(words)
            lane = self.rng.randrange(LANES)
            shards[corrupt][w, lane] ^= self.rng.randrange(1, 256)
        matrix = GF(self.matrices[p])
        bad = 0
        for r in range(m):
            acc = GF(shards[k + r])
            for j in range(k):
                acc += matrix[r, j] * GF(shards[j])
            if np.any(np.array(acc) != 0):
                bad |= 1 << r
        self.command(1, p, 0, 0, NONE, False)
        self.columns(list(enumerate(shards)), words)
        self.chk.append(bad)
        self.counts["bad" if bad else "clean"] += 1

    def rewrite(self, p, matrix=None, shape=None, keep=()):
        """New coefficients, and with shape a new (k, m, l), loaded at the next barrier."""
        if shape is not None:
            self.ks[p], self.ms[p], self.ls[p] = shape
        self.matrices[p] = cauchy(self.ks[p], self.rng) if matrix is None else matrix
        self.rewrites += profile_writes(p, self.ks[p], self.ms[p], self.matrices[p], self.ls[p],
                                        keep)
        self.cache.flush(p)

    def erasures(self, p, lost_data, lost_parity):
        k, m = self.ks[p], self.ms[p]
        lost = self.rng.sample(range(k), lost_data)
        lost += [k + r for r in self.rng.sample(range(m), lost_parity)]
        return lost


def sweep(st, offsets):
    """A coefficient write at every offset around the miss of a rebuild, then the pattern again."""
    p = 7
    k, m = st.ks[p], st.ms[p]
    lost = [2, 9]
    rows = list(range(len(lost)))
    base = 0x4000 + 0x100 * p
    for offset in offsets:
        # the word of row 0 that holds c(0, 2), redrawn until the erased block stays invertible
        address = base + 0x40 + 4 * (lost[0] // 4)
        old = st.matrices[p].copy()
        while True:
            new = old.copy()
            new[0, 0:4] = [st.rng.randrange(256) for _ in range(4)]
            block = GF(new[np.ix_(rows, lost)])
            if new[0, lost[0]] != old[0, lost[0]] and np.linalg.det(block) != 0:
                break
        word = sum(int(new[0, b]) << (8 * b) for b in range(4))
        again = sum(int(old[0, b]) << (8 * b) for b in range(4))
        st.sweeps.append((offset & 0xFF) | (address << 8) | (again << 24) | (address << 56) |
                          (word << 72))
        st.cache.flush(p)
        st.rebuild(p, lost, "short", hold=1, unchecked=True)
        st.matrices[p] = new
        st.cache.flush(p)
        st.rebuild(p, lost, "short", hold=2)


def swap(st):
    """Erased blocks whose elimination meets a zero pivot in column 1 or 2, so the inverter takes
    the pivot from a lower row, each rebuilt once solved and once from the cache."""
    p = 7
    for lost, block in (([0, 1, 2], [[1, 1, 0], [1, 1, 1], [0, 1, 1]]),
                        ([0, 1, 2, 3], [[1, 0, 0, 0], [0, 1, 1, 0], [0, 1, 1, 1], [0, 0, 1, 1]])):
        rows = list(range(len(lost)))
        matrix = st.matrices[p].copy()
        matrix[np.ix_(rows, lost)] = block
        assert np.linalg.det(GF(matrix[np.ix_(rows, lost)])) != 0
        st.rewrite(p, matrix)
        assert st.rebuild(p, lost, "short", barrier=True) == MISS
        assert st.rebuild(p, lost, "full") == HIT
    st.rewrite(p)
    assert st.rebuild(p, [0, 1, 2], "short", barrier=True) == MISS


def encoder_stream(stream, count):
    rng = random.Random(stream.rng.randrange(1 << 30))
    nrng = np.random.default_rng(rng.randrange(1 << 30))
    inputs, expect = [], []
    for s in range(count):
        p = rng.randrange(ENC_PROFILES)
        k, m = stream.ks[p], stream.ms[p]
        unit = rng.choice(UNIT_WORDS[:2])
        if rng.random() < 0.5:
            lengths = [unit] * k
        else:
            first = 2 * rng.randrange(1, unit // 2 + 1)
            lengths = [first] + [2 * rng.randrange(1, first // 2 + 1)
                                 for _ in range(rng.randrange(0, k))]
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
        matrix = GF(stream.matrices[p])
        for r in range(m):
            acc = GF(np.zeros((words0, LANES), dtype=np.uint8))
            for j, n in enumerate(lengths):
                column = np.zeros((words0, LANES), dtype=np.uint8)
                column[:n] = data[j]
                acc += matrix[r, j] * GF(column)
            for w in range(words0):
                value = word_hex(acc[w]) | (r << 256) | (int(w == words0 - 1) << 258)
                expect.append(value)
    return inputs, expect


def stream(st, stripes):
    rng = st.rng

    # cache: four misses, a hit, the oldest replaced, then the replaced pattern misses again
    p = 6
    patterns = [[0], [1, 4], [0, 2, 5], [0, 1, 2, 3], [3, 7]]
    order = [0, 1, 2, 3, 0, 4, 0, 1]
    seen = [st.rebuild(p, patterns[i], "short") for i in order]
    assert seen == [MISS, MISS, MISS, MISS, HIT, MISS, MISS, MISS], seen

    # reload between two rebuilds of the same pattern
    p = 7
    lost = [2, 9, 16]
    assert st.rebuild(p, lost, "short") == MISS
    assert st.rebuild(p, lost, "short") == HIT
    reset_at = len(st.dat) // 2
    st.rewrite(p)
    assert st.rebuild(p, lost, "short", barrier=True) == MISS
    assert st.rebuild(p, lost, "full") == HIT

    # a matrix that is not Cauchy: column 1 repeats column 0 and column 5 is zero, so the
    # rebuilds of shards 0 and 1 together or of shard 5 are singular, and shard 0 alone is not
    matrix = st.matrices[p].copy()
    matrix[:, 1] = matrix[:, 0]
    matrix[:, 5] = 0
    st.rewrite(p, matrix)
    pair = GF(matrix[np.ix_([0, 1], [0, 1])])
    assert np.linalg.det(pair) == 0 and matrix[0, 5] == 0 and matrix[0, 0] != 0
    assert st.rebuild(p, [0, 1], "short", barrier=True) == MISS
    assert st.rebuild(p, [0, 1], "full") == MISS
    assert st.rebuild(p, [5], "short") == MISS
    assert st.rebuild(p, [0], "short") == MISS
    assert st.rebuild(p, [0, 1, 17], "short") == MISS
    assert st.rebuild(p, [0], "short") == HIT
    assert st.counts["singular"] == 4
    st.rewrite(p)
    assert st.rebuild(p, lost, "short", barrier=True) == MISS

    # every erasure count, all-parity survivors, data and parity lost together
    for e in range(1, 5):
        st.rebuild(1, st.erasures(1, e, 0), "full" if e == 2 else "short")
        st.rebuild(1, st.erasures(1, e, 4 - e), "short")
    st.rebuild(6, [0, 1, 2, 3], "full")
    st.rebuild(5, [0, 1], "short")
    st.rebuild(5, [0, 1, 2], "short")
    st.rebuild(0, [0, 3, 4], "short")

    # checks: clean, a bad data unit, a bad parity unit
    for p in (1, 2, 6, 0):
        st.check(p, "short", None)
        st.check(p, "short", rng.randrange(st.ks[p]))
        st.check(p, "short", st.ks[p] + rng.randrange(st.ms[p]))
    st.check(3, "full", None)

    # random mix drawn from a few patterns per profile, so that hits and misses mix
    pool = {}
    for _ in range(stripes):
        p = rng.randrange(PROFILES)
        k, m = st.ks[p], st.ms[p]
        kind = "full" if rng.random() < 0.15 else "short"
        if rng.random() < 0.25:
            corrupt = rng.choice([None, rng.randrange(k + m)])
            st.check(p, kind, corrupt)
            continue
        if p not in pool:
            pool[p] = []
            for _ in range(3):
                data_lost = rng.randrange(1, min(k, m) + 1)
                parity_lost = rng.randrange(0, m - data_lost + 1)
                pool[p].append(st.erasures(p, data_lost, parity_lost))
        st.rebuild(p, rng.choice(pool[p]), kind)

    assert st.counts["e"] == {1, 2, 3, 4} and st.counts["kinds"] == {"full", "short"}
    assert st.counts["all_parity"] >= 2 and st.counts["bad"] and st.counts["clean"]
    return reset_at


def write(st, build, stripes, reset_at):
    enc_in, enc_exp = encoder_stream(st, stripes)

    os.makedirs(build, exist_ok=True)

    def dump(name, values, digits):
        with open(os.path.join(build, name), "w") as handle:
            for value in values:
                handle.write(f"{value:0{digits}x}\n")

    dump("rsd_regs.hex", [(a << 32) | d for a, d in st.regs], 12)
    dump("rsd_rewrite.hex", [(a << 32) | d for a, d in st.rewrites], 12)
    cmds = []
    for check, p, erase, surv, barrier, expect, dat, par, chk, hold, singular in st.cmds:
        value = check | (p << 1) | (erase << 4) | (surv << 20) | (int(barrier) << 40)
        value |= (expect << 41) | (dat << 43) | (par << 75) | (chk << 107) | (hold << 139)
        value |= int(singular) << 141
        cmds.append(value)
    dump("rsd_cmd.hex", cmds, 36)
    dump("rsd_dat.hex", st.dat, 71)
    dump("rsd_par.hex", st.par, 65)
    dump("rsd_sweep.hex", st.sweeps or [0], 26)
    dump("rsd_chk.hex", st.chk, 1)
    dump("rsd_enc_in.hex", enc_in, 72)
    dump("rsd_enc_exp.hex", enc_exp, 65)
    counts = [len(st.regs), len(st.rewrites), len(cmds), len(st.dat), len(st.par), len(st.chk),
              len(enc_in), len(enc_exp), reset_at, len(st.sweeps)]
    dump("rsd_count.hex", counts, 8)


def main():
    build = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    stripes = int(sys.argv[3]) if len(sys.argv) > 3 else 40
    st = Stream(seed)
    reset_at = 0

    if len(sys.argv) > 4 and sys.argv[4] == "sweep":
        sweep(st, range(-4, 24))
    else:
        reset_at = stream(st, stripes)
    if len(sys.argv) > 4 and sys.argv[4] == "swap":
        swap(st)
    write(st, build, stripes, reset_at)


if __name__ == "__main__":
    main()
