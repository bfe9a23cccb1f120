#!/usr/bin/env python3
"""Stored objects, requests and the expected streams and completions for the en_get_ctl testbench."""
import os
import random
import struct
import sys

import crc32c

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import lrc, stripe  # noqa: E402

UNIT_BYTES = (4096, 8192, 16384)
OP_GET, OP_MIGRATE, OP_SCRUB = 2, 3, 4
ST_OK, ST_INVALID, ST_DMA, ST_UNREC, ST_CORRUPT = 0, 1, 5, 6, 7
ST_TOO_LARGE, ST_NO_BUFFER, ST_UNCHANGED, ST_SINGULAR = 2, 3, 8, 9
REC_BASE = 0x1000_0000
BUF_BASE = 0x2000_0000
BUF_BYTES = 1 << 20
AUX_BASE = 0x3000_0000
ERR_BASE = 0x7000_0000

# profile: (k, m, l), loaded into the configuration that en_rs would report
PROFILES = [(4, 2, 0), (8, 3, 0), (16, 4, 0), (1, 3, 0), (4, 0, 0), (6, 1, 0), (12, 4, 0),
            (2, 2, 0)]
# the lrc mode holds LRC(8,2,2) with overlapping local rows, LRC(6,1,2) and the LRC(12,2,2) of
# the test data document
LRC_PROFILES = [(4, 2, 0), (8, 4, 2), (16, 4, 0), (1, 3, 0), (4, 0, 0), (6, 3, 1), (12, 4, 2),
                (2, 2, 0)]
# a singular job follows a clean one, so that the decode side is empty and it starts early
LRC_KINDS = ["single", "double_local", "double_global", "e016", "redo", "unrec_plan",
             "unrec_late", "clean", "singular", "l_invalid", "parity_only", "mig_degraded",
             "mig_unrec", "scrub", "dmaver", "rs_degraded"]


class Image:
    def __init__(self):
        self.lines = {}

    def write(self, address, data):
        for index, byte in enumerate(data):
            line, lane = divmod(address + index, 64)
            self.lines.setdefault(line, bytearray(64))[lane] = byte

    def read(self, address, length):
        out = bytearray()
        for index in range(length):
            line, lane = divmod(address + index, 64)
            out.append(self.lines.get(line, bytes(64))[lane])
        return bytes(out)


def words(data):
    return [data[i:i + 32] for i in range(0, len(data), 32)]


def hexword(data):
    return bytes(reversed(data.ljust(32, b"\0"))).hex()


def unit_span(clen, k, unit, s, j):
    rest = clen - s * k * unit - j * unit
    if rest <= 0:
        return 0
    return unit if rest >= unit else stripe.ceil64(rest)


def coefficients(k, m, l, rng):
    # the local rows of LRC(8,2,2) overlap on shards 3 and 4, where the lower row repairs
    if (k, m, l) == (8, 4, 2):
        rows = lrc.lrc_matrix(k, m, l)
        return [[int(j <= 4) for j in range(k)], [int(j >= 3) for j in range(k)]] + rows[2:]
    if l:
        return lrc.lrc_matrix(k, m, l)
    return [[rng.randrange(1, 256) for _ in range(k)] for _ in range(m)]


def lrc_pattern(k, m, l, support, coef, want, rng, filled):
    """A random erasure set of 2 to m shards with a filled data shard whose plan is want."""
    for _ in range(10000):
        chosen = rng.sample(range(k + m), rng.randrange(2, m + 1))
        erased = sum(1 << i for i in chosen)
        if not any(i in filled for i in chosen):
            continue
        result = lrc.plan(k, m, l, support, erased)
        outcome = result["outcome"]
        if outcome == lrc.OK and lrc.singular(coef, k, erased, result["rows"]):
            outcome = lrc.SINGULAR
        if outcome == want:
            return erased
    raise ValueError(f"no {want} pattern for k {k} m {m} l {l}")


def add_alt(alts, alt_cols, number, op, mig, named, failing, status, k, m, unit, clen, profile,
            stored, victim, mode, planner):
    """Stripe 0 on the named erasures alone, which phase A sends when it starts before the verify
    pass ends, for a job whose final erasure set differs or that does not decode."""
    if op != OP_GET or mig or status in (ST_INVALID,) or mode == "perf":
        return
    mask = (1 << (k + m)) - 1
    early = named & mask
    if not early & ((1 << k) - 1) or bin(early).count("1") > m:
        return
    if not failing and status == ST_OK:
        return
    # no early start when the plan of the named erasures has too few rows
    plan = planner(early)
    if plan["outcome"] != lrc.OK:
        return
    surv = plan["survivors"]
    words_n = unit_span(clen, k, unit, 0, 0) // 32
    order = [i for i in range(k + m) if surv >> i & 1]
    first = len(alt_cols)
    for i in order:
        span = unit_span(clen, k, unit, 0, i if i < k else 0)
        unit_data = bytes(stored[i][:span]) if i != victim else bytes(span)
        column = words(unit_data.ljust(words_n * 32, b"\0"))
        for w, word in enumerate(column):
            alt_cols.append((i == order[-1] and w == words_n - 1, i, w, words_n, word))
    rows = bin(early & ((1 << k) - 1)).count("1")
    alts.append((number, profile, early & ((1 << k) - 1), surv, rows, words_n, first,
                 len(alt_cols) - first, int(status != ST_OK)))


def main():
    build, seed = sys.argv[1], int(sys.argv[2])
    mode = sys.argv[3] if len(sys.argv) > 3 else "mix"
    rng = random.Random(seed)
    image = Image()
    lrc_mode = mode == "lrc"
    profiles = LRC_PROFILES if lrc_mode else PROFILES
    coef = [coefficients(k, m, l, rng) for k, m, l in profiles]
    supports = [lrc.supports(coef[p], k) + [0] * (4 - m) for p, (k, m, _) in enumerate(profiles)]
    jobs, cpls, gjobs, strs, cmds, cols, pars, chks, rpts = [], [], [], [], [], [], [], [], []
    madm, mobjs, mgos = [], [], []
    alts, alt_cols = [], []
    alt_sing, cmd_sing = [], []
    buffer_index = 0
    count = {"mix": 40, "small": 60, "scrub": 24, "rpterr": 24, "perf": 6, "early": 24,
             "singular": 32, "earlyskip": 24, "invalid": 14, "emptycrc": 16, "earlytiny": 32,
             "earlyfast": 24, "earlywait": 24, "lrc": 3 * len(LRC_KINDS)}[mode]
    early_mode = mode in ("early", "singular", "earlyskip", "earlytiny", "earlyfast", "earlywait")

    for number in range(count):
        job = number % 16
        kind = rng.choice(["clean", "clean", "degraded", "degraded", "degraded", "unrec",
                           "invalid", "scrub", "scrub", "dmarec", "dmaver", "corrupt",
                           "gend_corrupt", "gend_dma", "migrate", "migrate", "migrate"])
        if mode in ("scrub", "rpterr"):
            kind = "scrub"
        if mode == "invalid":
            kind = "invalid"
        if mode == "emptycrc":
            kind = "clean"
        if early_mode:
            kind = rng.choice(["keep", "redo", "redo", "unrec", "dmaver"] if mode != "earlyskip"
                              else ["keep", "redo", "named_unrec", "named_unrec"])
        # the stand-in en_rs reports the early stripe, or the stripes on the final set, singular
        sing_early = sing_final = False
        if mode == "singular":
            sing_early = rng.random() < 0.6
            if kind == "keep":
                sing_final = sing_early
            elif kind == "redo":
                sing_final = not sing_early if rng.random() < 0.7 else sing_early
        profile = rng.choice([0, 1, 2, 3, 4, 5, 6, 7])
        if mode == "perf":
            kind, profile = "perf", 1
        if early_mode or mode == "emptycrc":
            profile = rng.choice([0, 1, 2, 5, 6, 7])
        if mode == "earlyfast":
            profile = 7
        # RS(1,3) with all but one shard named, so the verify pass reads one unit
        if mode == "earlywait":
            profile = 3
        if lrc_mode:
            kind = LRC_KINDS[number % len(LRC_KINDS)]
            profile = 6
            if kind in ("single", "double_local", "double_global", "redo") and number % 3 == 2:
                profile = rng.choice([1, 5])
            if kind == "rs_degraded":
                profile = rng.choice([0, 2, 7])
        k, m, l = profiles[profile]

        def planner(erased, k=k, m=m, l=l, support=supports[profile]):
            return lrc.plan(k, m, l, support[:m], erased)

        unit_code = rng.randrange(3) if mode != "small" else 0
        if mode == "perf":
            unit_code = 2
        unit = UNIT_BYTES[unit_code]
        if mode == "perf":
            # a 1 MiB object at 2:1 with its 16 block headers
            clen = 524288 + 16 * 8
        elif mode in ("earlytiny", "earlyfast", "earlywait"):
            clen = rng.randrange(1, 64 * k + 2)
        elif early_mode:
            clen = rng.randrange(k * unit // 2, 3 * k * unit)
        elif mode == "small":
            clen = rng.randrange(1, 3 * k * unit)
        elif mode == "emptycrc":
            clen = rng.randrange(1, (k - 1) * unit)
        elif lrc_mode:
            # every shard holds bytes, so any shard can fail its crc
            clen = rng.randrange((k - 1) * unit + 1, 2 * k * unit)
        else:
            clen = rng.choice([rng.randrange(1, 64 * k + 2), rng.randrange(1, 2 * k * unit + 1),
                               k * unit, k * unit + 1, rng.randrange(1, 3 * k * unit)])
        length = clen * 2 + rng.randrange(64)
        obj = bytes(rng.randrange(256) for _ in range(clen))
        data = stripe.data_shards(obj, k, unit)
        par = stripe.parity_shards(data, coef[profile], m)
        shards = data + par
        handles = []
        for i in range(k + m):
            handles.append(BUF_BASE + buffer_index * BUF_BYTES)
            buffer_index += 1
        crcs = [crc32c.crc32c(shard) for shard in shards]
        rec = REC_BASE + number * 0x1000
        tier, pool = rng.randrange(4), rng.randrange(16)
        record = bytearray(320)
        policy, ctime = rng.randrange(64), rng.getrandbits(63)
        struct.pack_into("<BBBBBBBB", record, 0, 1, profile, k, m, tier, pool, unit_code, policy)
        struct.pack_into("<QQQ", record, 8, length, clen, ctime)
        # every other record names the archive format, which a MIGRATE passes on in madm
        record[32] = number % 2
        record[33] = l
        for i, handle in enumerate(handles):
            struct.pack_into("<Q", record, 64 + 8 * i, handle)
        for i, crc in enumerate(crcs):
            struct.pack_into("<I", record, 224 + 4 * i, crc)
        op = OP_SCRUB if kind == "scrub" else OP_GET
        named = 0
        failing = 0
        gend_status = ST_OK
        rs_corrupt = 0
        err_rec = 0
        aux, auxlen = AUX_BASE + number * 0x1000, rng.randrange(0, 4)
        # every other scrub of this mode writes its reports where the write completes with err
        rpt_err = mode == "rpterr" and number % 2 == 1
        if rpt_err:
            aux = ERR_BASE + 0x0800_0000 + number * 0x1000
        status = ST_OK

        # the last data shard holds no bytes, and its record crc is not the zero of an empty shard
        if mode == "emptycrc":
            struct.pack_into("<I", record, 224 + 4 * (k - 1), rng.randrange(1, 1 << 32))
            failing |= 1 << (k - 1)

        if kind == "invalid":
            fault = number % 7 if mode == "invalid" else rng.randrange(7)
            if fault == 0:
                record[0] = 2
            elif fault == 1:
                record[2] = (k % 16) + 1
            elif fault == 2:
                record[6] = 3
            elif fault == 3:
                struct.pack_into("<Q", record, 16, 0)
            elif fault == 4:
                rec += 8
            elif fault == 5:
                op = OP_MIGRATE
                aux += 16
            else:
                struct.pack_into("<Q", record, 8, 0)
            status = ST_INVALID
        if kind == "l_invalid":
            record[33] = rng.choice([x for x in range(m + 1) if x != l] + [8 | l])
            status = ST_INVALID
        lrc_named = None
        if lrc_mode:
            filled = [j for j in range(k) if data[j]]
            if kind in ("single", "redo", "unrec_late", "dmaver", "mig_degraded"):
                lrc_named = 1 << rng.choice(filled)
            elif kind == "double_local":
                pick = rng.sample(filled, 2)
                if profile == 6:
                    pick = [rng.randrange(6), rng.randrange(6, 12)]
                lrc_named = (1 << pick[0]) | (1 << pick[1])
            elif kind == "double_global":
                pick = rng.sample(filled, 2)
                if profile == 6:
                    base = rng.choice([0, 6])
                    pick = [base + j for j in rng.sample(range(6), 2)]
                lrc_named = (1 << pick[0]) | (1 << pick[1])
            elif kind == "e016":
                lrc_named = 0b1000011
            elif kind in ("unrec_plan", "mig_unrec"):
                lrc_named = lrc_pattern(k, m, l, supports[profile][:m], coef[profile],
                                        lrc.UNRECOVERABLE, rng, filled)
            elif kind == "singular":
                lrc_named = lrc_pattern(k, m, l, supports[profile][:m], coef[profile],
                                        lrc.SINGULAR, rng, filled)
            elif kind == "parity_only":
                lrc_named = sum(1 << (k + r) for r in rng.sample(range(m), rng.randrange(1, 3)))
            elif kind == "rs_degraded":
                lrc_named = sum(1 << i for i in rng.sample(filled, rng.randrange(1, m + 1)))
            if kind == "redo":
                spare = [i for i in range(k + m) if not lrc_named >> i & 1]
                while True:
                    fail = 1 << rng.choice(spare)
                    if planner(lrc_named | fail)["outcome"] == lrc.OK:
                        break
                failing |= fail
            if kind == "unrec_late":
                # three more erasures beside the named one leave too few rows
                while True:
                    extra = rng.sample([i for i in range(k + m) if not lrc_named >> i & 1], 3)
                    final = lrc_named | sum(1 << i for i in extra)
                    if planner(final)["outcome"] != lrc.OK:
                        break
                for i in extra:
                    failing |= 1 << i
                status = ST_UNREC
            if kind in ("mig_degraded", "mig_unrec"):
                kind = "migrate"
            if kind == "dmaver":
                kind = "dmaver_early"
            if kind == "scrub" and rng.random() < 0.5:
                failing |= 1 << rng.randrange(k + m)
        mig = None
        if kind == "migrate":
            op = OP_MIGRATE
            outcome = rng.choice(["ok", "ok", "ok", "unchanged", "too_large", "no_buffer",
                                  "write_err", "corrupt"])
            mstatus = {"unchanged": ST_UNCHANGED, "too_large": ST_TOO_LARGE,
                       "no_buffer": ST_NO_BUFFER}.get(outcome, ST_OK)
            new = (rng.randrange(4), rng.randrange(8), rng.randrange(3), rng.randrange(16),
                   rng.randrange(1, 17), rng.randrange(5))
            if lrc_mode:
                outcome, mstatus = "ok", ST_OK
            mig = [mstatus, new, outcome != "write_err", outcome]
            if outcome == "corrupt" and m > 0:
                kind = "corrupt_mig"
            elif m > 0 and rng.random() < 0.5:
                kind = "degraded_mig"
        if kind in ("degraded", "unrec", "corrupt", "corrupt_mig", "degraded_mig") and m > 0 and \
                not lrc_mode:
            lost = m + 1 if kind == "unrec" else rng.randrange(1, m + 1)
            chosen = rng.sample(range(k + m), min(lost, k + m))
            if kind != "unrec" and rng.random() < 0.7:
                data_pick = [j for j in range(k) if data[j]]
                if data_pick and not any(j < k for j in chosen):
                    chosen[0] = rng.choice(data_pick)
            for i in chosen:
                if rng.random() < 0.5 or len(shards[i]) == 0:
                    named |= 1 << i
                else:
                    failing |= 1 << i
            if rng.random() < 0.3:
                named |= 1 << rng.randrange(k + m, 20) if k + m < 20 else 0
            if kind == "unrec":
                status = ST_UNREC
            if kind in ("corrupt", "corrupt_mig"):
                rs_corrupt = 1
        if kind == "perf":
            named = (1 << 2) | (1 << 5)
        if lrc_named is not None:
            named = lrc_named
        if early_mode:
            lost = rng.randrange(1, m + 1) if mode != "earlywait" else m
            filled = [j for j in range(k) if data[j]]
            named = 1 << rng.choice(filled)
            others = [i for i in range(k + m) if not named >> i & 1]
            picks = rng.sample(others, lost - 1 if kind in ("keep", "dmaver") else m)
            for i in picks[:lost - 1]:
                named |= 1 << i
            # more than m named erasures, so the early start is skipped
            if kind == "named_unrec":
                for i in picks:
                    named |= 1 << i
            if kind == "redo":
                spare = [i for i in others if not named >> i & 1 and shards[i]]
                failing |= 1 << rng.choice(spare)
            if kind == "unrec":
                for i in picks[lost - 1:]:
                    if shards[i]:
                        failing |= 1 << i
                # the status of the common erasure step above holds only while the picks have
                # bytes to fail, which a small object may not give
                status = ST_UNREC if bin(named | failing).count("1") > m else ST_OK
            if kind == "dmaver":
                kind = "dmaver_early"
        if kind == "scrub" and not lrc_mode:
            if rng.random() < 0.5 and m > 0 and len(par[0]) > 0:
                failing |= 1 << (k + rng.randrange(m))
            filled = [j for j in range(k) if data[j]]
            if rng.random() < 0.5 and filled:
                failing |= 1 << rng.choice(filled)
        if kind == "gend_corrupt":
            gend_status = ST_CORRUPT
        if kind == "gend_dma":
            gend_status = ST_DMA

        # stored shards, corrupted where their crc must fail
        stored = [bytearray(shard) for shard in shards]
        for i in range(k + m):
            if failing >> i & 1 and stored[i]:
                spot = rng.randrange(len(stored[i]))
                stored[i][spot] ^= 1 << rng.randrange(8)
        for i in range(k + m):
            image.write(handles[i], bytes(stored[i]))
        if kind == "dmarec":
            rec = ERR_BASE + number * 0x1000
            err_rec = 1
            status = ST_DMA
        image.write(rec & ~63, bytes(record)) if kind != "dmarec" else None
        victim = -1
        if kind in ("dmaver", "dmaver_early"):
            victim = rng.randrange(k + m)
            if kind == "dmaver_early":
                victim = rng.choice([i for i in range(k + m) if not named >> i & 1 and shards[i]])
            if shards[victim]:
                handles_err = ERR_BASE + number * 0x1000
                struct.pack_into("<Q", record, 64 + 8 * victim, handles_err)
                image.write(rec, bytes(record))
                status = ST_DMA
        mline = (0, 0, 0, 0, 0, 0, 0, 0)
        if mig:
            mline = (mig[0],) + mig[1] + (int(mig[2]),)
        jobs.append((op, job, rec, number, named, aux, auxlen, gend_status, rs_corrupt) + mline)
        madm.append((job, policy, length, ctime, clen, tier, aux, record[32]) if mig else None)
        if status in (ST_INVALID, ST_DMA) and kind in ("invalid", "dmarec", "l_invalid"):
            cpls.append((job, status, 0, 0, 0, 0, 0, 0, 0, 0))
            continue
        alt_count = len(alts)
        add_alt(alts, alt_cols, number, op, mig, named, failing, status, k, m, unit, clen,
                profile, stored, victim, mode, planner)
        if len(alts) != alt_count:
            if lrc_mode:
                early = named & ((1 << (k + m)) - 1)
                sing_early = lrc.singular(coef[profile], k, early, planner(early)["rows"])
            alt_sing.append((number, int(sing_early)))
        if kind in ("dmaver", "dmaver_early") and status == ST_DMA:
            cpls.append((job, ST_DMA, tier, profile, unit_code, pool, clen, length, None, 0))
            madm[-1] = None
            continue

        mask = (1 << (k + m)) - 1
        erase = 0 if op == OP_SCRUB else (named & mask) | failing
        if op != OP_SCRUB and bin(erase).count("1") > m:
            cpls.append((job, ST_UNREC, tier, profile, unit_code, pool, clen, length, erase, 0))
            madm[-1] = None
            continue
        stripes = (clen + k * unit - 1) // (k * unit)

        if op == OP_SCRUB:
            bad_count = 0
            for s in range(stripes if m > 0 else 0):
                words_n = unit_span(clen, k, unit, s, 0) // 32
                cmds.append((1, profile, 0, mask))
                cmd_sing.append(0)
                for i in range(k + m):
                    span = unit_span(clen, k, unit, s, i if i < k else 0)
                    unit_data = bytes(stored[i][s * unit:s * unit + span])
                    column = words(unit_data.ljust(words_n * 32, b"\0"))
                    for w, word in enumerate(column):
                        cols.append((i == k + m - 1 and w == words_n - 1, i, w, words_n, word))
                bad = 0
                units = [bytes(stored[j][s * unit:s * unit + unit_span(clen, k, unit, s, j)])
                         for j in range(k)]
                units = [u.ljust(words_n * 32, b"\0") for u in units]
                check = stripe.parity_shards(units, coef[profile], m)
                for r in range(m):
                    if check[r] != bytes(stored[k + r][s * unit:s * unit + words_n * 32]):
                        bad |= 1 << r
                chks.append(bad)
                if bad:
                    if bad_count < auxlen:
                        entry = struct.pack("<IIQ", s, bad, 0)
                        rpts.append((aux + 16 * bad_count, entry))
                    bad_count += 1
            result = (failing << 32) | (int(bad_count > auxlen) << 16) | min(bad_count, 0xFFFF)
            if rpt_err and min(bad_count, auxlen) > 0:
                cpls.append((job, ST_DMA, tier, profile, unit_code, pool, clen, length, None, 0))
            else:
                cpls.append((job, ST_OK, tier, profile, unit_code, pool, clen, length, result, 0))
            continue
        data_erased = [j for j in range(k) if erase >> j & 1]
        degraded = bool(data_erased)
        surv = 0
        if degraded:
            plan = planner(erase)
            if plan["outcome"] != lrc.OK:
                cpls.append((job, ST_UNREC, tier, profile, unit_code, pool, clen, length, erase, 0))
                madm[-1] = None
                continue
            surv = plan["survivors"]
            if lrc_mode:
                sing_final = lrc.singular(coef[profile], k, erase, plan["rows"])
        if mig and mig[0] != ST_OK:
            if mig[0] == ST_UNCHANGED:
                cpls.append((job, ST_UNCHANGED, tier, profile, unit_code, pool, clen, length, 0, 0))
            else:
                cpls.append((job, mig[0], 0, 0, 0, 0, 0, 0, 0, 0))
            continue

        # get, or the rebuild of a migrate
        if not mig and not sing_final:
            gjobs.append((job, number, length))
        corrupt = False
        out = bytearray(obj)
        for s in range(stripes):
            words_n = unit_span(clen, k, unit, s, 0) // 32
            if degraded:
                cmds.append((0, profile, erase & ((1 << k) - 1), surv))
                cmd_sing.append(int(sing_final))
                order = [i for i in range(k + m) if surv >> i & 1]
                for i in order:
                    span = unit_span(clen, k, unit, s, i if i < k else 0)
                    unit_data = bytes(stored[i][s * unit:s * unit + span])
                    column = words(unit_data.ljust(words_n * 32, b"\0"))
                    for w, word in enumerate(column):
                        cols.append((i == order[-1] and w == words_n - 1, i, w, words_n, word))
                for rank, j in enumerate(data_erased):
                    span = unit_span(clen, k, unit, s, j)
                    row = bytes(shards[j][s * unit:s * unit + span]).ljust(words_n * 32, b"\0")
                    # a singular matrix gives zero rows
                    if sing_final:
                        row = bytes(len(row))
                    if rs_corrupt and rank == 0 and s == 0:
                        row = bytes([row[0] ^ 0x5A]) + row[1:]
                        if span > 0:
                            corrupt = True
                            out[j * unit] ^= 0x5A
                    for w, word in enumerate(words(row)):
                        pars.append((rank, w == words_n - 1, word))
        if sing_final:
            cpls.append((job, ST_SINGULAR, tier, profile, unit_code, pool, clen, length,
                         erase | surv << 32, 0))
            continue
        # every rebuilt data shard is checked against the crc in the record
        for j in data_erased:
            rebuilt = bytearray(shards[j])
            if rs_corrupt and j == data_erased[0] and rebuilt:
                rebuilt[0] ^= 0x5A
            if crc32c.crc32c(bytes(rebuilt)) != struct.unpack_from("<I", record, 224 + 4 * j)[0]:
                corrupt = True
        for x in range(0, clen, 32):
            piece = bytes(out[x:x + 32])
            (mobjs if mig else strs).append((x + 32 >= clen, len(piece), piece))
        if mig:
            mgos.append((job, int(not corrupt)))
            nt, np_, nu, npool, nk, nm = mig[1]
            result = (erase << 32) | (nm << 8) | nk
            if corrupt:
                status = ST_CORRUPT
            elif not mig[2]:
                status = ST_DMA
            else:
                status = ST_OK
            # the stand-in en_stripe returns a new clen derived from the streamed length
            new_clen = clen + 4096 + 64 * job if status == ST_OK else clen
            cpls.append((job, status, nt, np_, nu, npool, new_clen, length,
                         None if status != ST_OK else result, 1))
            continue
        status = ST_OK
        if gend_status == ST_DMA:
            status = ST_DMA
        elif corrupt or gend_status == ST_CORRUPT:
            status = ST_CORRUPT
        cpls.append((job, status, tier, profile, unit_code, pool, clen, length,
                     erase | surv << 32, 0))

    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "mem.hex"), "w") as out:
        for line in sorted(image.lines):
            out.write("%x %s\n" % (line * 64, bytes(reversed(image.lines[line])).hex()))
    with open(os.path.join(build, "jobs.hex"), "w") as out:
        for line in jobs:
            out.write(" ".join("%x" % value for value in line) + "\n")
    with open(os.path.join(build, "cpl.hex"), "w") as out:
        for job, status, tier, profile, unit_code, pool, clen, length, result, rel in cpls:
            out.write("%x %x %x %x %x %x %x %x %x %x %x\n" % (
                job, status, tier, profile, unit_code, pool, clen, length,
                0 if result is None else result, 1 if result is None else 0, rel))
    with open(os.path.join(build, "madm.hex"), "w") as out:
        for entry in madm:
            if entry:
                out.write("%x %x %x %x %x %x %x %x\n" % entry)
    with open(os.path.join(build, "mobj.hex"), "w") as out:
        for last, count_bytes, piece in mobjs:
            out.write("%x %x %s\n" % (int(last), count_bytes, hexword(piece)))
    with open(os.path.join(build, "mgo.hex"), "w") as out:
        for job, ok in mgos:
            out.write("%x %x\n" % (job, ok))
    with open(os.path.join(build, "gjob.hex"), "w") as out:
        for job, number, length in gjobs:
            out.write("%x %x %x\n" % (job, number, length))
    with open(os.path.join(build, "str.hex"), "w") as out:
        for last, count_bytes, piece in strs:
            out.write("%x %x %s\n" % (int(last), count_bytes, hexword(piece)))
    with open(os.path.join(build, "cmd.hex"), "w") as out:
        for check, profile, erase, surv in cmds:
            out.write("%x %x %x %x\n" % (check, profile, erase, surv))
    with open(os.path.join(build, "col.hex"), "w") as out:
        for last, col, w, words_n, word in cols:
            out.write("%x %x %x %x %s\n" % (int(last), col, w, words_n, hexword(word)))
    with open(os.path.join(build, "par.hex"), "w") as out:
        for rank, last, word in pars:
            out.write("%x %x %s\n" % (rank, int(last), hexword(word)))
    with open(os.path.join(build, "chk.hex"), "w") as out:
        for bad in chks:
            out.write("%x\n" % bad)
    with open(os.path.join(build, "rpt.hex"), "w") as out:
        for address, entry in rpts:
            out.write("%x %s\n" % (address, bytes(reversed(entry)).hex()))
    with open(os.path.join(build, "alt.hex"), "w") as out:
        for line in alts:
            out.write(" ".join("%x" % value for value in line) + "\n")
    with open(os.path.join(build, "altcol.hex"), "w") as out:
        for last, col, w, words_n, word in alt_cols:
            out.write("%x %x %x %x %s\n" % (int(last), col, w, words_n, hexword(word)))
    with open(os.path.join(build, "altsing.hex"), "w") as out:
        for number, flag in alt_sing:
            out.write("%x %x\n" % (number, flag))
    with open(os.path.join(build, "cmdsing.hex"), "w") as out:
        for flag in cmd_sing:
            out.write("%x\n" % flag)
    with open(os.path.join(build, "prof.hex"), "w") as out:
        for (k, m, l), rows in zip(profiles, supports):
            out.write("%x %x %x %s\n" % (k, m, l, " ".join("%x" % row for row in rows)))


if __name__ == "__main__":
    main()
