#!/usr/bin/env python3
"""Objects, plans and the expected shards, CRCs and records for the en_stripe testbench."""
import os
import random
import struct
import sys

import crc32c
import galois
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import lrc  # noqa: E402

# plain Python for the prime field, which galois would otherwise compile with numba in every run
galois.GF(2, compile="python-calculate")
GF = galois.GF(2**8, irreducible_poly=0x11D)
UNIT_BYTES = (4096, 8192, 16384)

# outcomes of the MIGRATE objects, in turn
MIG_OUTCOMES = ("ok", "no_go", "data_error", "parity_error", "late_go", "record_error", "ok")

# profile: (k, m)
PROFILES = [(4, 2), (8, 3), (16, 4), (1, 3), (4, 0), (6, 1), (12, 4), (2, 2)]

# profile 6 holds LRC(12,2,2) in the lrc cases
LRC_PROFILE = 6
LRC_L = 2


def cauchy(k, rng):
    points = rng.sample(range(256), 4 + k)
    xs, ys = points[:4], points[4:]
    matrix = np.zeros((4, 16), dtype=np.uint8)
    for r in range(4):
        for j in range(k):
            matrix[r, j] = int(GF(1) / (GF(xs[r]) + GF(ys[j])))
    return matrix


def ceil64(value):
    return (value + 63) // 64 * 64


def layout(obj, k, unit):
    """Data shards of the compressed object, padded as the interface requires."""
    clen = len(obj)
    stripe = k * unit
    full, rest = divmod(clen, stripe)
    shards = []
    for j in range(k):
        length = full * unit
        if rest > j * unit:
            length += min(unit, ceil64(rest - j * unit))
        shards.append(bytearray(length))
    for x, byte in enumerate(obj):
        s, y = divmod(x, stripe)
        j, offset = divmod(y, unit)
        shards[j][s * unit + offset] = byte
    return shards


def parity(shards, k, m, unit, matrix):
    stripes = (len(shards[0]) + unit - 1) // unit
    out = [bytearray() for _ in range(m)]
    for s in range(stripes):
        span = min(unit, len(shards[0]) - s * unit)
        units = []
        for j in range(k):
            piece = shards[j][s * unit:s * unit + span]
            piece = piece + bytearray(span - len(piece))
            units.append(GF(np.frombuffer(bytes(piece), dtype=np.uint8)))
        for r in range(m):
            acc = GF(np.zeros(span, dtype=np.uint8))
            for j in range(k):
                acc += GF(int(matrix[r, j])) * units[j]
            out[r] += bytes(np.array(acc, dtype=np.uint8))
    return out


def record(plan, clen, handles, crcs):
    head = struct.pack("<BBBBBBBBQQQ", 1, plan["profile"], plan["k"], plan["m"], plan["tier"],
                       plan["pool"], plan["unit"], plan["policy"], plan["len"], clen,
                       plan["ctime"])
    body = head + bytes([plan["fmt"], plan["l"]]) + bytes(30)
    for i in range(20):
        body += struct.pack("<Q", handles[i] if i < len(handles) else 0)
    for i in range(20):
        body += struct.pack("<I", crcs[i] if i < len(crcs) else 0)
    body += bytes(16)
    assert len(body) == 320
    return body


def cases(rng, small, local):
    """(profile, unit code, clen) for every object."""
    out = []
    if small:
        for _ in range(48):
            out.append((rng.randrange(len(PROFILES)), rng.randrange(3), rng.randrange(1, 300)))
        return out
    # a stripe exactly, one byte past, 64 * k + 1 bytes past
    for profile, unit in ((0, 0), (1, 1), (2, 0)):
        k = PROFILES[profile][0]
        stripe = k * UNIT_BYTES[unit]
        out.append((profile, unit, stripe))
        out.append((profile, unit, stripe + 1))
        out.append((profile, unit, stripe + 64 * k + 1))
    # replication, no parity, every unit size, short objects
    out.append((3, 1, 20000))
    out.append((3, 2, 1))
    out.append((4, 0, 30000))
    out.append((2, 2, 300000))
    out.append((1, 2, 70000))
    out.append((5, 1, 31))
    out.append((6, 0, 64 * 12))
    out.append((7, 2, 33))
    out.append((0, 2, 16384 * 2 + 64))
    # ends on a unit boundary inside a stripe, and on a 1 KiB command boundary
    out.append((0, 1, 8192 * 2))
    out.append((1, 0, 4096 * 3 + 1024))
    out.append((5, 2, 16384 + 1024 + 32))
    for _ in range(6):
        profile = rng.randrange(len(PROFILES))
        unit = rng.randrange(3)
        out.append((profile, unit, rng.randrange(1, 40000)))
    # LRC(12,2,2): a stripe exactly, one byte and 64 * k + 1 bytes past, several stripes
    if local:
        for unit in range(3):
            stripe = 12 * UNIT_BYTES[unit]
            out.append((LRC_PROFILE, unit, stripe))
            out.append((LRC_PROFILE, unit, stripe + 1))
            out.append((LRC_PROFILE, unit, stripe + 64 * 12 + 1))
        out.append((LRC_PROFILE, 0, 3 * 12 * 4096 + 5000))
    return out


def main():
    build = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    small = len(sys.argv) > 3 and sys.argv[3] == "small"
    mig = len(sys.argv) > 3 and sys.argv[3] == "mig"
    local = len(sys.argv) > 3 and sys.argv[3] == "lrc"
    rng = random.Random(seed)
    nrng = np.random.default_rng(seed)
    # a generator of its own for l keeps the other fields of every case as they were
    local_rng = random.Random(seed + 1)

    matrices = [cauchy(k, rng) for k, _ in PROFILES]
    profile_l = [0] * len(PROFILES)
    if local:
        k, m = PROFILES[LRC_PROFILE]
        matrices[LRC_PROFILE] = np.zeros((4, 16), dtype=np.uint8)
        matrices[LRC_PROFILE][:m, :k] = lrc.lrc_matrix(k, m, LRC_L)
        profile_l[LRC_PROFILE] = LRC_L
    regs = []
    for p, (k, m) in enumerate(PROFILES):
        base = 0x4000 + 0x100 * p
        regs.append((base, k | (m << 8) | (profile_l[p] << 16)))
        for r in range(4):
            for q in range(4):
                word = int.from_bytes(bytes(matrices[p][r, 4 * q:4 * q + 4]), "little")
                regs.append((base + 0x40 + 16 * r + 4 * q, word))

    plans, handle_words, obj_words, expect, completions = [], [], [], [], []
    parity_bytes, mobj_words, goes, results, records, error_lines = [], [], [], [], [], []
    mig_count = 0
    parity_total = 0
    next_buffer = 0x10_0000_0000
    for index, (profile, unit_code, clen) in enumerate(cases(rng, small, local)):
        k, m = PROFILES[profile]
        unit = UNIT_BYTES[unit_code]
        plan = {
            "job": rng.randrange(16), "k": k, "m": m, "profile": profile, "unit": unit_code,
            "pool": rng.randrange(16), "tier": rng.randrange(4), "policy": rng.randrange(64),
            "len": rng.randrange(1, 1 << 32), "ctime": rng.getrandbits(64),
            "rec": 0x2_0000_0000 + index * 0x1000 + 64 * rng.randrange(60),
            "fmt": rng.randrange(2), "l": local_rng.randrange(m + 1),
        }
        obj = bytes(nrng.integers(0, 256, size=clen, dtype=np.uint8))
        shards = layout(obj, k, unit)
        shards += parity(shards, k, m, unit, matrices[profile]) if m else []
        handles = []
        for _ in range(k + m):
            handles.append(next_buffer)
            next_buffer += 0x40000 + 0x1000 * rng.randrange(4)
        crcs = [crc32c.crc32c(bytes(shard)) for shard in shards]
        rec = record(plan, clen, handles, crcs)

        # a MIGRATE object writes its record only with a go of ok and no write error
        is_mig = mig and (index % 2 == 1 or rng.random() < 0.3)
        outcome = "put"
        if is_mig:
            outcome = MIG_OUTCOMES[mig_count % len(MIG_OUTCOMES)]
            mig_count += 1
            if outcome == "parity_error" and m == 0:
                outcome = "data_error"
            if outcome == "data_error":
                shard = rng.randrange(k)
                if len(shards[shard]) == 0:
                    shard = 0
                line = rng.randrange(len(shards[shard])) // 1024 * 1024
                error_lines.append(handles[shard] + line)
            elif outcome == "parity_error":
                error_lines.append(handles[k + m - 1] + (len(shards[k + m - 1]) - 1) // 1024 * 1024)
            elif outcome == "record_error":
                error_lines.append(plan["rec"])
            good = outcome in ("ok", "late_go")
            goes.append(plan["job"] | int(outcome != "no_go") << 4 | int(outcome == "late_go") << 5)
            results.append(plan["job"] | int(good) << 4 | clen << 8)
        elif mig and rng.random() < 0.5:
            # a failed PUT record write completes after the next plan and must not fail it
            error_lines.append(plan["rec"])
        write_record = not is_mig or good or outcome == "record_error"

        plans.append(plan["job"] | k << 4 | m << 9 | profile << 12 | unit_code << 15 |
                     plan["pool"] << 17 | plan["tier"] << 21 | plan["policy"] << 23 |
                     plan["len"] << 29 | plan["ctime"] << 61 | plan["rec"] << 125 |
                     int(is_mig) << 189 | plan["fmt"] << 190 | plan["l"] << 191)
        for i, handle in enumerate(handles):
            handle_words.append(handle | int(i == len(handles) - 1) << 64)

        position = 0
        while position < clen:
            size = 32 if rng.random() < 0.7 else rng.randrange(1, 33)
            size = min(size, clen - position)
            last = position + size == clen
            piece = obj[position:position + size]
            clen_field = clen if last else rng.getrandbits(32)
            (mobj_words if is_mig else obj_words).append(
                int.from_bytes(piece, "little") | size << 256 | int(last) << 262 |
                clen_field << 263 | plan["job"] << 295)
            position += size

        for shard, handle in zip(shards, handles):
            for offset in range(0, len(shard), 32):
                expect.append(handle + offset | int.from_bytes(shard[offset:offset + 32],
                                                               "little") << 64)
        parity_total += sum(len(shard) for shard in shards[k:])
        if write_record:
            for offset in range(0, 320, 32):
                expect.append(plan["rec"] + offset | int.from_bytes(rec[offset:offset + 32],
                                                                    "little") << 64)
            parity_bytes.append(parity_total)
            records.append(plan["rec"])
        if not is_mig:
            completions.append(plan["job"] | plan["tier"] << 4 | profile << 6 | unit_code << 9 |
                               plan["pool"] << 11 | k << 15 | m << 20 | clen << 23)

    os.makedirs(build, exist_ok=True)

    def dump(name, values, digits):
        with open(os.path.join(build, name), "w") as handle:
            for value in values:
                handle.write(f"{value:0{digits}x}\n")

    dump("st_regs.hex", [a << 32 | d for a, d in regs], 12)
    dump("st_plan.hex", plans, 49)
    dump("st_hdl.hex", handle_words, 17)
    dump("st_obj.hex", obj_words, 75)
    dump("st_exp.hex", expect, 80)
    dump("st_cpl.hex", completions, 14)
    dump("st_pbytes.hex", parity_bytes, 16)
    dump("st_mobj.hex", mobj_words or [0], 75)
    dump("st_go.hex", goes or [0], 2)
    dump("st_result.hex", results or [0], 10)
    dump("st_rec.hex", records, 16)
    dump("st_errline.hex", error_lines or [0], 16)
    dump("st_count.hex", [len(regs), len(plans), len(handle_words), len(obj_words), len(expect),
                          len(mobj_words), len(goes), len(records), len(error_lines),
                          len(completions)], 8)


if __name__ == "__main__":
    main()
