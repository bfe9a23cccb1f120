#!/usr/bin/env python3
"""Self-test of the reference model against its rules and the lz4, galois and crc32c packages."""
# covers: REQ-CALL-007

import itertools
import os
import struct
import sys
import tempfile
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import crc32c as crc32c_package  # noqa: E402
import galois  # noqa: E402
import lz4.block  # noqa: E402
import numpy as np  # noqa: E402

from enmodel import archive, block, check, gen, lrc, lz4fmt, lzc, readpath, stripe, tier  # noqa: E402
from enmodel.case import Case  # noqa: E402
from enmodel.check import check_object, check_stripes, galois_table  # noqa: E402
from enmodel.device import Device  # noqa: E402


def plain_keys(block):
    """Key and 12-bit hash of every hashable position."""
    count = len(block) - 3
    if count <= 0:
        return [], []
    raw = np.frombuffer(block, dtype=np.uint8).astype(np.uint32)
    key = raw[:count] | raw[1:count + 1] << 8 | raw[2:count + 2] << 16 | raw[3:count + 3] << 24
    mixed = key ^ (key >> 13) ^ ((key << 7) & 0xFFFFFFFF)
    hashed = (mixed ^ (mixed >> 12) ^ (mixed >> 24)) & 0xFFF
    return key.tolist(), hashed.tolist()


def plain_chain(block):
    """C(w) of every window from the position table."""
    size = len(block)
    keys, hashes = plain_keys(block)
    hashable = len(keys)
    valid = [False] * 4096
    table_pos = [0] * 4096
    table_key = [0] * 4096
    windows = (size + 8 - 1) // 8
    chain = [0] * windows
    previous = 0
    accept_limit = size - 12
    for w in range(windows):
        base = w * 8
        seen = 0
        winners = []
        for p in range(base, min(base + 8, hashable)):
            bank_bit = 1 << (hashes[p] & 0xF)
            if not seen & bank_bit:
                seen |= bank_bit
                winners.append(p)
        candidates = []
        for p in winners:
            entry = hashes[p]
            if valid[entry] and table_key[entry] == keys[p] and p < accept_limit:
                candidates.append(p - table_pos[entry])
        for p in winners:
            entry = hashes[p]
            valid[entry] = True
            table_pos[entry] = p
            table_key[entry] = keys[p]
        if candidates and previous not in candidates:
            previous = candidates[0]
        chain[w] = previous
    return chain


def plain_parse(block, chain):
    """Sequences (literal start, literal count, offset, match length) of the block."""
    size = len(block)
    data = block

    def equal(w, x):
        offset = chain[w]
        return offset != 0 and x >= offset and x < size and data[x] == data[x - offset]

    sequences = []
    in_match = False
    start = offset = literal = 0
    end_limit = size - 5
    start_limit = size - 12
    for x in range(size):
        w = x >> 3
        if in_match:
            if x < end_limit and ((chain[w] == offset and equal(w, x)) or
                                  (w >= 1 and chain[w - 1] == offset and equal(w - 1, x))):
                continue
            sequences.append((literal, start - literal, offset, x - start))
            literal = x
            in_match = False
        if x < start_limit and chain[w] and equal(w, x) and equal(w, x + 1) \
                and equal(w, x + 2) and equal(w, x + 3):
            offset = chain[w]
            low = max(literal, 8 * w - 8)
            start = x
            while start - 1 >= low and equal(w, start - 1):
                start -= 1
            in_match = True
    return sequences


def plain_compress(block):
    """Position by position from the algorithm text, to check the vectorized compressor."""
    block = bytes(block)
    if len(block) < 13:
        return lz4fmt.encode_sequences(block, [])
    return lz4fmt.encode_sequences(block, plain_parse(block, plain_chain(block)))


TESTS = []


def test(function):
    TESTS.append(function)
    return function


@test
def crc32c_matches_package():
    assert block.crc32c(b"123456789") == 0xE3069283
    rng = gen.Rng(1)
    for length in list(range(0, 70)) + [4095, 4096, 65536]:
        data = rng.bytes(length)
        assert block.crc32c(data) == crc32c_package.crc32c(data), length
    data = rng.bytes(1000)
    assert block.crc32c(data[600:], block.crc32c(data[:600])) == crc32c_package.crc32c(data)


@test
def header_fields():
    header = block.pack_header(65536, True, 0xDEADBEEF)
    assert struct.unpack("<Q", header)[0] == 0xDEADBEEF_80010000
    fields = block.unpack_header(header)
    assert fields["slen"] == 65536 and fields["raw"] and fields["crc"] == 0xDEADBEEF


@test
def raw_rule():
    random = gen.Rng(2).bytes(65536)
    encoded = block.encode_block(random, lzc.compress)
    fields = block.unpack_header(encoded)
    assert fields["raw"] and fields["slen"] == 65536 and encoded[8:] == random
    for length in range(1, 15):
        fields = block.unpack_header(block.encode_block(bytes(length), lzc.compress))
        assert fields["raw"] and fields["slen"] == length, length
    fields = block.unpack_header(block.encode_block(bytes(15), lzc.compress))
    assert fields["raw"]
    zeros = block.encode_block(bytes(65536), lzc.compress)
    fields = block.unpack_header(zeros)
    assert not fields["raw"] and fields["slen"] == len(zeros) - 8 < 1000


@test
def object_layout():
    data = gen.gen_2to1(200000, 3)
    obj = block.compress_object(data)
    blocks = block.parse_object(obj)
    assert len(blocks) == 4
    assert block.worst_case_clen(200000) == 200032
    check_object(obj, data)


@test
def lzc_golden():
    assert lzc.compress(b"abc") == bytes.fromhex("30616263")
    expected = bytes.fromhex("8f" + "00" * 8 + "0800" + "20" + "50" + "00" * 5)
    assert lzc.compress(bytes(64)) == expected


@test
def lzc_decodes_everywhere():
    rng = gen.Rng(4)
    samples = [bytes(length) for length in (1, 12, 13, 14, 20, 100)]
    samples += [rng.bytes(length) for length in (1, 13, 64, 1000)]
    samples += [gen.gen_2to1(length, 5 + length) for length in (13, 17, 100, 4096, 65536)]
    samples += [gen.gen_logs(65536, 6), gen.gen_json(40000, 7), gen.gen_sorted_column(65536, 8)]
    samples += [b"ab" * 5000, b"abc" * 7 + rng.bytes(9) + b"abc" * 30, b"\x01" * 65536]
    for data in samples:
        payload = lzc.compress(data)
        assert lz4.block.decompress(payload, uncompressed_size=len(data)) == data, len(data)
        assert lz4fmt.decode(payload) == data


@test
def lzc_matches_plain_reading():
    rng = gen.Rng(12)
    samples = [part[offset:offset + 65536] for _, part in gen.corpus_parts()
               for offset in (0, 131072) if offset < len(part)]
    for seed in range(60):
        length = rng.between(1, 3000)
        samples.append(gen.gen_2to1(length, seed) if seed % 2 else gen.gen_logs(length, seed))
    samples += [bytes(n) for n in range(1, 30)] + [b"ab" * n for n in range(1, 30)]
    for data in samples:
        assert lzc.compress(data) == plain_compress(data), len(data)


@test
def case_statuses():
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests",
                                    "cases"))
    from put_cases import CASES
    for name, expected in (("no_buffer", [3, 3, 0, 3, 4, 0]), ("invalid", [1] * 12 + [0]),
                           ("err_record", [5, 0]), ("pool_return_sets", [5] * 16 + [0] * 51),
                           ("cons_refill", [0] * 4)):
        case = CASES[name]()
        case.finish()
        assert [done.status for done in case.dev.completions] == expected, name


@test
def lzc_sequence_rules():
    data = gen.gen_2to1(65536, 9)
    chain = lzc.chain_offsets(data)
    sequences = lzc.parse(data, chain)
    position = 0
    for start, literals, offset, match in sequences:
        assert start == position and match >= 4 and 1 <= offset <= 65535
        assert start + literals + match <= len(data) - 5
        assert start + literals < len(data) - 12 + 8
        position = start + literals + match


@test
def gf_matches_galois():
    field = galois.GF(2**8, irreducible_poly=0x11D, compile="python-calculate")
    values = np.arange(256)
    for b in range(256):
        assert np.array_equal(stripe.MUL[b], np.array(field(values) * field(b))), b
    assert np.array_equal(stripe.MUL, galois_table())
    for a in range(1, 256):
        assert stripe.gf_mul(a, stripe.gf_inv(a)) == 1


@test
def galois_cache():
    fresh = check.galois_products()
    assert np.array_equal(galois_table(), fresh)
    with tempfile.TemporaryDirectory() as folder:
        assert np.array_equal(check.load_table(folder), fresh)
        [name] = os.listdir(folder)
        path = os.path.join(folder, name)
        assert galois.__version__ in name
        with open(path, "rb") as handle:
            whole = handle.read()
        assert np.array_equal(check.load_table(folder), fresh)

        # a damaged file is computed again and replaced
        for damaged in (b"", whole[:len(whole) // 2], b"\x93NUMPY" + bytes(200),
                        whole.replace(b"(256, 256)", b"(256, 255)")):
            with open(path, "wb") as handle:
                handle.write(damaged)
            assert np.array_equal(check.load_table(folder), fresh)
            with open(path, "rb") as handle:
                assert handle.read() == whole
        assert os.listdir(folder) == [name]


@test
def cauchy_is_mds():
    field = galois.GF(2**8, irreducible_poly=0x11D, compile="python-calculate")
    for k, m in ((4, 2), (8, 3), (16, 4), (3, 1)):
        generator = np.vstack([np.eye(k, dtype=np.uint8),
                               np.array(stripe.cauchy(k, m), dtype=np.uint8)])
        rng = gen.Rng(10 + k)
        for _ in range(20):
            rows = sorted(set(rng.below(k + m) for _ in range(3 * k)))
            while len(rows) < k:
                rows = sorted(set(rows) | {rng.below(k + m)})
            rows = rows[:k]
            assert np.linalg.det(field(generator[rows])) != 0, (k, m, rows)


@test
def shard_lengths():
    assert stripe.shard_lengths(4 * 4096, 4, 4096) == [4096] * 4
    assert stripe.shard_lengths(4 * 4096 + 1, 4, 4096) == [4160, 4096, 4096, 4096]
    assert stripe.shard_lengths(4 * 4096 + 257, 4, 4096) == [4096 + 320, 4096, 4096, 4096]
    assert stripe.shard_lengths(4096 + 1, 4, 4096) == [4096, 64, 0, 0]
    assert stripe.shard_lengths(1, 8, 16384) == [64] + [0] * 7
    assert stripe.shard_lengths(10 * 4096 + 100, 4, 4096) == [12288, 12288, 8192 + 128, 8192]


@test
def stripes_and_parity():
    for k, m, unit, length in ((4, 2, 4096, 100000), (8, 3, 16384, 300001), (1, 2, 4096, 5000),
                               (16, 4, 4096, 70001), (6, 0, 8192, 50000)):
        obj = block.compress_object(gen.gen_2to1(length, k + length))
        coef = stripe.replication(m) if k == 1 else stripe.cauchy(k, m)
        shards, crcs = stripe.encode(obj, k, m, unit, coef)
        check_stripes(obj, shards, crcs, k, m, unit, coef)
        if k == 1:
            assert all(shard == shards[0] for shard in shards)


@test
def buffer_fit():
    assert stripe.max_clen(8192, 4, 4096) == 32768
    assert stripe.max_clen(12288, 4, 8192) == 36864
    assert stripe.max_clen(4096, 4, 16384) == 4096
    for bufsize, k, unit in ((8192, 4, 4096), (12288, 4, 8192), (20480, 8, 4096),
                             (4096, 4, 16384)):
        limit = stripe.max_clen(bufsize, k, unit)
        assert stripe.shard_lengths(limit, k, unit)[0] <= bufsize
        assert stripe.shard_lengths(limit + 1, k, unit)[0] > bufsize


@test
def tier_rule():
    thresholds = [0, 100, 200, 300]
    assert [tier.tier_of(a, thresholds) for a in (0, 99, 100, 250, 300, 10**12)] == [0, 0, 1, 2,
                                                                                   3, 3]
    assert tier.tier_of(5, [10, 20, 30, 40]) == 0
    assert tier.age(100, 200) == 0 and tier.age(300, 100) == 200


@test
def device_put_round_trip():
    case = Case("selftest")
    case.profile(0, 4, 2)
    case.pool(0, 16)
    case.policy(0, (0, 0, 1))
    case.queue(0)
    case.start()
    data = gen.gen_logs(70000, 20)
    case.put(0, data, segments=[(3, 1000), (5, 30000)])
    case.doorbell(0)
    done = case.dev.completions[0]
    assert done.status == 0 and done.written
    entry = done.entry
    assert entry[2] == 0 and entry[3] == 1 and entry[16] == 4 and entry[17] == 2
    assert struct.unpack_from("<I", entry, 24)[0] == 70000
    record = case.dev.mem.read(done.record, 320)
    assert record[0] == 1 and record[2] == 4 and record[3] == 2 and record[6] == 1
    assert struct.unpack_from("<QQ", record, 8) == (70000, done.clen)
    check_object(done.obj, data)


@test
def held_returns():
    case = Case("selftest")
    case.profile(0, 4, 2)
    handles = case.pool(0, 200, bufsize=16384, size=8)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.start()
    records = [case.record() for _ in range(12)]
    for record in records:
        case.put(0, gen.gen_2to1(1000, 30), record=record)
    case.error(records[0], records[-1] + 320, "w")
    case.dev.hold_returns()
    case.doorbell(0)
    assert [done.status for done in case.dev.completions] == [tier.ST_DMA_ERROR] * 12
    taken = [h for done in case.dev.completions for h in done.handles]
    assert taken == handles[:72]
    pool = case.dev.pools[0]
    assert case.dev.read_reg(0x3018) == len(pool.store) << 8 and pool.cons == 128
    case.dev.release_returns()
    assert list(pool.store) == handles[72:136] + taken
    assert case.dev.read_reg(0x3018) == 127 << 8 and 0 in case.dev.returned


@test
def generators_are_fixed():
    assert crc32c_package.crc32c(gen.gen_2to1(65536, 1)) == GOLDEN["sequence"]
    for name, data in gen.corpus_parts():
        assert crc32c_package.crc32c(data) == GOLDEN[name], name


@test
def two_to_one_ratio():
    data = gen.gen_2to1(1 << 20, 1)
    compressed = sum(len(lz4.block.compress(data[i:i + 65536], store_size=False))
                     for i in range(0, len(data), 65536))
    assert 1.9 <= len(data) / compressed <= 2.1, len(data) / compressed


@test
def corpus_ratio():
    import ratio
    assert ratio.main() == 0


@test
def register_refusals():
    device = Device()
    assert device.write_reg(0x1014, 1) == 0
    assert device.write_reg(0x1000, 0x1000) == 2
    assert device.write_reg(0x1010, 3) == 2
    device.write_reg(0x1014, 0)
    assert device.write_reg(0x1010, 3) == 0
    assert device.write_reg(0x1018, 8) == 2 and device.write_reg(0x1018, 7) == 0
    assert device.write_reg(0x0100, 0) == 2


@test
def rebuild_matches_encoder():
    for k, m, unit, length in ((4, 2, 4096, 90000), (8, 3, 8192, 200001), (12, 4, 4096, 150000),
                               (1, 2, 4096, 3000)):
        obj = block.compress_object(gen.gen_2to1(length, 40 + k))
        coef = stripe.replication(m) if k == 1 else stripe.cauchy(k, m)
        shards, crcs = stripe.encode(obj, k, m, unit, coef)
        record = readpath.Record(1, 0, k, m, 0, 0, {4096: 0, 8192: 1}[unit], 0, length,
                                 len(obj), 0, [0] * 20, crcs + [0] * (20 - len(crcs)))
        rng = gen.Rng(k * 100 + m)
        for _ in range(12):
            erased = 0
            for _ in range(rng.between(1, m)):
                erased |= 1 << rng.below(k + m)
            survivors = {i: shards[i] for i in range(k + m) if not erased >> i & 1}
            data, rebuilt = readpath.rebuild(record, coef, erased, survivors)
            assert data == shards[:k], (k, m, erased)
            assert rebuilt == [j for j in range(k) if erased >> j & 1]
            assert readpath.destripe(record, data) == obj


@test
def block_decoder_against_lz4():
    rng = gen.Rng(77)
    for data in (gen.gen_2to1(65536, 3), gen.gen_logs(65536, 4), rng.bytes(1000), bytes(5000)):
        for payload in (lz4.block.compress(data, store_size=False), lzc.compress(data)):
            out, error = lz4fmt.decode_block(payload, len(data))
            assert error == lz4fmt.ERR_OK and out == data
    data = gen.gen_2to1(65536, 5)
    payload = lzc.compress(data)
    first = lz4fmt.offset_positions(payload)[0]

    def with_offset(value):
        return payload[:first] + struct.pack("<H", value) + payload[first + 2:]

    cases = [(with_offset(0), len(data), lz4fmt.ERR_OFFSET_ZERO),
             (with_offset(0xFFFF), len(data), lz4fmt.ERR_OFFSET_FAR),
             (payload[:-3], len(data), lz4fmt.ERR_INPUT_SHORT),
             (payload[:first + 1], len(data), lz4fmt.ERR_INPUT_SHORT),
             (payload, len(data) - 1, lz4fmt.ERR_OUTPUT_LONG),
             (payload, len(data) + 1, lz4fmt.ERR_OUTPUT_SHORT)]
    for bad, ulen, expected in cases:
        assert lz4fmt.decode_block(bad, ulen)[1] == expected, expected

        # the library takes an offset of zero as a copy of the bytes being written
        if expected == lz4fmt.ERR_OFFSET_ZERO:
            continue
        try:
            accepted = len(lz4.block.decompress(bad, uncompressed_size=ulen)) == ulen
        except lz4.block.LZ4BlockError:
            accepted = False
        assert not accepted, expected


def read_case():
    case = Case("selftest")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    case.queue(0)
    case.start()
    return case


@test
def device_get():
    case = read_case()
    data = gen.gen_2to1(150000, 31)
    records = [case.store(data, 0, 0) for _ in range(5)]
    other = case.store(gen.gen_logs(70000, 32), 1, 1)
    stored = readpath.Record.unpack(case.dev.mem.read(records[2], 320))
    case.poke(stored.handles[3] + 10, b"\xff")
    stored = readpath.Record.unpack(case.dev.mem.read(records[3], 320))
    case.poke(stored.handles[0] + 10, b"\xff")
    case.poke(stored.handles[1] + 10, b"\xff")
    plans = [(records[0], 0, 0, 0, 0), (records[1], 0b100001, 0, 0b100001, 0b11110),
             (records[2], 0b1, 0, 0b1001, 0b110110), (records[3], 0b100, 6, 0b111, 0),
             (records[4], 1 << 19, 0, 0, 0),
             (other, 0b10000000011, 0, 0b10000000011, 0b1111111100)]
    for record, erase, _, _, _ in plans:
        length = 150000 if record != other else 70000
        case.get(0, record, length, case.destination(length, [(3, 7000)]), erase=erase)
    case.doorbell(0)
    for done, (record, _, status, erased, survivors) in zip(case.dev.completions, plans):
        assert done.status == status, (done.status, status)
        assert struct.unpack_from("<Q", done.entry, 16)[0] == erased | survivors << 32
        assert done.entry[8:12] == bytes([0, 0 if record != other else 1, 0 if record != other
                                          else 1, 0])
        if status == 0:
            expected = data if record != other else gen.gen_logs(70000, 32)
            assert done.source == expected


@test
def device_scrub():
    case = read_case()
    record = case.store(gen.gen_2to1(180000, 33), 0, 0)
    stored = readpath.Record.unpack(case.dev.mem.read(record, 320))
    case.poke(stored.handles[5] + 4096 + 5, b"\x01")
    case.poke(stored.handles[0] + 3 * 4096, b"\x01")
    case.poke(stored.handles[2] + 4 * 4096, b"\x01")
    case.scrub(0, record, 180000, 2)
    case.doorbell(0)
    done = case.dev.completions[0]
    assert done.status == 0
    assert struct.unpack_from("<Q", done.entry, 16)[0] == 3 | 1 << 16 | 0b100101 << 32
    aux = case.dev.mem.read_u64(case.dev.queues[0].sq + 48)
    report = case.dev.mem.read(aux, 48)
    assert struct.unpack_from("<IIQIIQ", report) == (1, 2, 0, 3, 3, 0)
    assert report[32:] == bytes([0x5A]) * 16


@test
def device_migrate():
    case = Case("selftest")
    case.profile(0, 8, 3)
    case.profile(1, 4, 2)
    case.pool(1, 12)
    never = (1 << 63) - 1
    case.policy(0, [(0, 0, 2), (1, 1, 0), (1, 1, 0), (1, 1, 0)], thresholds=(0, 1, never, never))
    case.policy(1, (0, 0, 2))
    case.queue(0)
    case.start()
    data = gen.gen_2to1(300000, 34)
    moved = case.store(data, 0, 2)
    stored = readpath.Record.unpack(case.dev.mem.read(moved, 320))
    case.poke(stored.handles[2] + 5, b"\x00\x00")
    same = case.store(data, 0, 2, policy=1)
    targets = [case.migrate(0, moved, len(data)), case.migrate(0, same, len(data))]
    case.doorbell(0)
    first, second = case.dev.completions
    assert first.status == 0 and second.status == tier.ST_UNCHANGED
    assert struct.unpack_from("<Q", first.entry, 16)[0] == 4 | 2 << 8 | 0b100 << 32
    record = readpath.Record.unpack(case.dev.mem.read(targets[0], 320))
    assert (record.profile, record.k, record.m, record.tier, record.pool, record.unit) == \
        (1, 4, 2, 1, 1, 0)
    assert record.handles[:6] == first.handles and record.clen == stored.clen
    lengths = record.lengths()
    shards = [case.dev.mem.read(h, n) for h, n in zip(record.handles, lengths)]
    obj = block.compress_object(data)
    check_stripes(obj, shards, record.crcs[:6], 4, 2, 4096, stripe.cauchy(4, 2))
    assert case.dev.mem.read(targets[1], 320) == bytes([0xA5]) * 320


def lz4_library(data):
    return lz4.block.compress(data, store_size=False)


def archive_objects():
    parts = gen.corpus_parts() + [("2to1 object", gen.gen_2to1(300001, 61))]
    for name, data in parts:
        yield name, block.compress_object(data)
        yield name + " lz4", block.compress_object(data, lz4_library)


@test
def arc_round_trip():
    # covers: REQ-ARC-001 REQ-ARC-002 REQ-ARC-020 REQ-ARC-040 REQ-ARC-041 REQ-ARC-050
    # covers: REQ-ARC-060
    coded_blocks = 0
    for name, obj in archive_objects():
        coded = archive.encode_object(obj)
        out, blocks = archive.decode_object(coded)
        assert out == obj, name
        assert not any(b["bad"] for b in blocks), name
        sources = block.parse_object(obj)
        offset = 0
        for source in sources:
            slen, is_archive, raw, crc = archive.header_fields(coded[offset:offset + 8])
            assert crc == source["crc"] and not (is_archive and raw), name
            if is_archive:
                coded_blocks += 1
                assert slen <= source["slen"] - archive.MARGIN, name
                assert slen == archive.DESC_BYTES + sum(
                    struct.unpack_from("<12H", coded, offset + 8 + archive.D_SLEN))
            else:
                assert slen == source["slen"] and raw == source["raw"], name
            offset += 8 + slen
        assert offset == len(coded)
    assert coded_blocks > 40


@test
def arc_classes():
    # covers: REQ-ARC-010
    assert archive.classify(b"\x30abc", False) == [1, 0, 0, 0]
    assert archive.classify(b"abc", True) == [0, 0, 0]
    payload = bytes([0xF0, 3]) + bytes(18) + b"\x01\x00" + bytes([0x0F, 1, 0, 255, 7]) + b"\x10z"
    assert archive.classify(payload, False) == [1] * 2 + [0] * 18 + [1] * 7 + [1, 0]
    assert archive.classify(b"\x00", False) == [1]
    for bad in (b"\x40abc", b"\x10a\x01", b"\x10a\x01\x00", b"\xf0\xff", b"\x1fa\x01\x00\xff"):
        assert archive.classify(bad, False) is None, bad
    for data in (gen.gen_2to1(65536, 62), gen.gen_logs(20000, 63)):
        payload = lzc.compress(data)
        classes = archive.classify(payload, False)
        literals = sum(1 for c in classes if c == 0)
        matched = len(data) - literals
        assert matched > 0 and literals + sum(classes) == len(payload)
        sequences = lzc.parse(data, lzc.chain_offsets(data))
        assert literals == len(data) - sum(match for _, _, _, match in sequences)


@test
def arc_code_rules():
    # covers: REQ-ARC-030
    assert archive.build_code([0] * 256) == [0] * 256
    one = [0] * 256
    one[200] = 70
    lengths = archive.build_code(one)
    assert lengths[200] == 1 and sum(lengths) == 1
    assert archive.canonical(lengths)[200] == 0

    hist = [0] * 256
    hist[97] = hist[98] = 1
    hist[99] = 2
    lengths = archive.build_code(hist)
    assert (lengths[99], lengths[97], lengths[98]) == (1, 2, 2)
    codes = archive.canonical(lengths)
    assert (codes[99], codes[97], codes[98]) == (0b0, 0b10, 0b11)

    # ties between leaves of equal count go to the larger symbol first
    hist = [0] * 256
    hist[1] = hist[2] = hist[3] = 1
    lengths = archive.build_code(hist)
    assert (lengths[1], lengths[2], lengths[3]) == (1, 2, 2)
    assert archive.canonical(lengths)[1:4] == [0b0, 0b10, 0b11]


@test
def arc_length_limit():
    # covers: REQ-ARC-030 REQ-ARC-031
    hist = [1] * 256
    fib = [1, 1]
    while len(fib) < 21:
        fib.append(fib[-1] + fib[-2])
    for i, count in enumerate(fib):
        hist[255 - i] = count
    assert sum(hist) <= 65536

    stats = {}
    lengths = archive.build_code(hist, stats)
    assert stats["depth"] > 11 and stats["symbols"] == 256
    assert all(1 <= length <= 11 for length in lengths)
    assert max(lengths) == 11 and archive.kraft(lengths) == 2048
    codes = archive.canonical(lengths)
    words = sorted(format(codes[s], f"0{lengths[s]}b") for s in range(256))
    assert all(not b.startswith(a) for a, b in zip(words, words[1:]))

    data = bytes(s for s in range(256) for _ in range(hist[s]))
    header = block.pack_header(len(data), True, 0)
    out, bad, kinds = archive.decode_block(*split(archive.encode_block(header, data)))
    assert not bad and out == header + data


def huffman_cost(hist):
    """Coded bits of an unlimited Huffman code, from a heap."""
    import heapq
    weights = [count for count in hist if count]
    heapq.heapify(weights)
    cost = 0
    while len(weights) > 1:
        joined = heapq.heappop(weights) + heapq.heappop(weights)
        cost += joined
        heapq.heappush(weights, joined)
    return cost


@test
def arc_complete_codes():
    # covers: REQ-ARC-030 REQ-ARC-031
    rng = gen.Rng(64)
    built = 0
    for _, obj in archive_objects():
        for source in block.parse_object(obj):
            classes = archive.classify(source["payload"], source["raw"])
            if classes is None:
                continue
            for part in archive.split_classes(source["payload"], classes):
                hist = archive.histogram(part)
                stats = {}
                lengths = archive.build_code(hist, stats)
                used = sum(1 for length in lengths if length)
                assert max(lengths) <= 11
                if used >= 2:
                    assert archive.kraft(lengths) == 2048
                    built += 1

                # below the limit the code costs exactly as much as a heap-built Huffman code
                if used >= 2 and stats["depth"] <= 11:
                    assert sum(h * n for h, n in zip(hist, lengths)) == huffman_cost(hist)
    for _ in range(300):
        hist = [0] * 256
        for _ in range(rng.between(2, 256)):
            hist[rng.below(256)] += rng.between(1, 1 << rng.between(0, 10))
        lengths = archive.build_code(hist)
        if sum(1 for h in hist if h) >= 2:
            assert archive.kraft(lengths) == 2048 and max(lengths) <= 11
            built += 1
    assert built > 300


def split(coded):
    return coded[:8], coded[8:]


@test
def arc_choice_of_form():
    # covers: REQ-ARC-040 REQ-ARC-041
    noise = gen.Rng(65).bytes(65536)
    kept = block.encode_block(noise, lzc.compress)
    assert block.unpack_header(kept)["raw"]
    assert archive.encode_block(*split(kept)) == kept

    # raw source form, literals only
    skewed = bytes(gen.Rng(66).below(16) * 7 for _ in range(40000))
    header = block.pack_header(len(skewed), True, block.crc32c(skewed))
    coded = archive.encode_block(header, skewed)
    slen, is_archive, raw, crc = archive.header_fields(coded)
    assert is_archive and not raw and coded[8] == 1 and slen <= len(skewed) - 512
    out, bad, _ = archive.decode_block(*split(coded))
    assert not bad and out == header + skewed

    # a form that saves less than the margin stays
    for length in (600, 900):
        data = gen.gen_logs(length, 67)
        source = block.encode_block(data, lzc.compress)
        payload_length = len(source) - 8
        shrunk = len(archive.archive_payload(source[8:], block.unpack_header(source)["raw"],
                                             archive.classify(source[8:], False)))
        assert shrunk > payload_length - 512
        assert archive.encode_block(*split(source)) == source

    # last block of one byte
    obj = block.compress_object(gen.gen_logs(65537, 68))
    coded = archive.encode_object(obj)
    assert coded.endswith(obj[-9:]) and coded[-9:-1] == obj[-9:-1]
    assert archive.decode_object(coded)[0] == obj

    # lz4 block that does not parse
    good = block.encode_block(gen.gen_2to1(65536, 69), lzc.compress)
    broken = block.pack_header(1000, False, 0) + good[8:1008]
    assert archive.classify(broken[8:], False) is None
    assert archive.encode_block(*split(broken)) == broken

    # archive blocks stay
    coded = archive.encode_block(*split(good))
    assert archive.header_fields(coded)[1] and archive.encode_block(*split(coded)) == coded


@test
def arc_objects_and_aborts():
    # covers: REQ-ARC-060 REQ-ARC-061 REQ-ARC-062
    obj = block.compress_object(gen.gen_2to1(200000, 70))
    coded = archive.encode_object(obj)
    first = archive.header_fields(coded)[0] + 8
    for cut in (3, 8, 5000, len(obj) - 100):
        part = archive.encode_object(obj[:cut])
        whole = archive.encode_object(obj[:block.unpack_header(obj)["slen"] + 8])
        if cut <= block.unpack_header(obj)["slen"] + 8:
            assert part == obj[:cut]
        else:
            assert part.startswith(whole)
        assert archive.decode_object(part)[0] == obj[:cut]
    tail = obj[first:]
    for bad in (block.pack_header(0, False, 0), struct.pack("<Q", 65537),
                struct.pack("<Q", 100 | 3 << 30)):
        mixed = obj[:block.unpack_header(obj)["slen"] + 8] + bad + tail
        out = archive.encode_object(mixed)
        assert out == coded[:first] + bad + tail
        assert archive.decode_object(out)[0] == mixed
        assert archive.decode_object(out)[1][-1]["whole"] is False


def craft(data, edit):
    """Archive block of data with its descriptor or streams changed by edit."""
    source = block.encode_block(data, lzc.compress)
    payload = bytearray(archive.encode_block(*split(source))[8:])
    header = source[:8]
    result = edit(payload, archive.classify(source[8:], False))
    if result is not None:
        payload = result
    crc = block.unpack_header(header)["crc"]
    return archive.make_header(len(payload), True, False, crc), bytes(payload), source


def stream_offset(payload, index):
    sizes = struct.unpack_from("<12H", payload, archive.D_SLEN)
    return archive.DESC_BYTES + sum(sizes[:index]), sizes[index]


@test
def arc_rejections():
    # covers: REQ-ARC-051 REQ-ARC-052
    data = gen.gen_2to1(65536, 71)

    def reserved(p, c):
        p[0] |= 2

    def source_count(p, c):
        p[archive.D_LIT] ^= 1

    def too_long(p, c):
        p[archive.D_LITCODE + 10] = 0xCC

    def oversubscribed(p, c):
        spot = next(i for i in range(128) if p[archive.D_SEQCODE + i] & 15 >= 2)
        p[archive.D_SEQCODE + spot] -= 1

    def incomplete(p, c):
        spot = next(i for i in range(128) if 1 <= p[archive.D_LITCODE + i] & 15 <= 10)
        p[archive.D_LITCODE + spot] += 1

    def stored(p, c):
        return p[:-1]

    def short(p, c):
        sizes = list(struct.unpack_from("<12H", p, archive.D_SLEN))
        sizes[0] -= 1
        sizes[1] += 1
        struct.pack_into("<12H", p, archive.D_SLEN, *sizes)

    def leftover(p, c):
        sizes = list(struct.unpack_from("<12H", p, archive.D_SLEN))
        sizes[11] += 1
        struct.pack_into("<12H", p, archive.D_SLEN, *sizes)
        return p + b"\x00"

    def bad_parse(p, c):
        payload = block.encode_block(data, lzc.compress)[8:]
        classes = list(c)
        spot = classes.index(0, 30000)
        classes[spot] = 1
        return bytearray(archive.archive_payload(payload, False, classes))

    def bad_crc(p, c):
        p[archive.D_CRC] ^= 0x40

    edits = [reserved, source_count, too_long, oversubscribed, incomplete, stored, short,
             leftover, bad_parse, bad_crc]
    for kind, edit in enumerate(edits, 1):
        header, payload, source = craft(data, edit)
        out, bad, kinds = archive.decode_block(header, payload)
        assert bad and kind in kinds, (kind, kinds)
        if kind <= 6:
            assert min(kinds) == kind, (kind, kinds)
            assert out == header + payload
        else:
            assert not kinds & {1, 2, 3, 4, 5, 6}, (kind, kinds)
            n = len(source) - 8
            assert out == archive.make_header(n, False, False, archive.header_fields(header)[3]) \
                + bytes(n)

    # a padding bit of one
    header, payload, source = craft(data, lambda p, c: None)
    for index in range(12):
        start, size = stream_offset(payload, index)
        altered = bytearray(payload)
        altered[start + size - 1] |= 1
        if altered == bytearray(payload):
            continue
        out, bad, kinds = archive.decode_block(header, bytes(altered))
        assert bad and kinds & {7, 8, 9, 10}
    assert archive.decode_block(*split(source)) == (source, False, set())

    # a short descriptor is kind 6 alone
    out, bad, kinds = archive.decode_block(archive.make_header(100, True, False, 5), bytes(100))
    assert bad and kinds == {6}


def archive_case():
    case = Case("selftest")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    case.pool(0, 24)
    case.pool(1, 24)
    never = (1 << 63) - 1
    tiers = [(0, 0, 0, 0), (1, 1, 2, 1), (0, 0, 0, 1), (0, 0, 0, 0)]
    case.policy(0, tiers, thresholds=(0, never, never, never))
    case.queue(0)
    case.start()
    return case, never


def shards_of(case, address):
    record = readpath.Record.unpack(case.dev.mem.read(address, 320))
    return record, [case.dev.mem.read(h, n) for h, n in zip(record.handles, record.lengths())]


@test
def arc_tier_register():
    # covers: REQ-ARC-070
    entry = tier.TierEntry.decode(0x1000 | 0x213)
    assert (entry.pool, entry.profile, entry.unit, entry.format) == (3, 1, 2, 1)
    assert entry.encode() == 0x1213 and tier.TierEntry().format == 0
    device = Device()
    device.write_reg(0x2024, 0x1000)
    assert device.policies[0].tiers[1].format == 1 and device.policies[0].tiers[0].format == 0


@test
def arc_device_put_get():
    # covers: REQ-ARC-070 REQ-ARC-071
    case, _ = archive_case()
    data = gen.gen_2to1(300000, 80)
    records = [case.record(), case.record()]
    case.put(0, data, record=records[0])
    case.put(0, data, record=records[1])
    case.get(0, records[1], len(data))
    case.get(0, records[1], len(data), erase=0b11)
    case.doorbell(0, upto=1)
    case.reg(0x2000 + 8, 0)
    case.reg(0x2000 + 12, 0)
    case.doorbell(0)
    first, done = case.dev.completions[:2]
    assert first.status == 0 and first.placement.format == 0
    assert done.status == 0 and done.placement.format == 1 and done.placement.tier == 1
    expected = archive.encode_object(block.compress_object(data))
    assert done.obj == expected and done.clen == len(expected)
    assert struct.unpack_from("<I", done.entry, 12)[0] == len(expected)
    record, shards = shards_of(case, done.record)
    assert record.format == 1 and record.clen == len(expected)
    check_stripes(expected, shards, record.crcs[:11], 8, 3, 16384, stripe.cauchy(8, 3))
    check_object(done.obj, data)
    for got in case.dev.completions[2:]:
        assert got.status == 0 and got.source == data
        assert struct.unpack_from("<I", got.entry, 12)[0] == len(expected)


@test
def arc_device_corrupt():
    # covers: REQ-ARC-051 REQ-ARC-052
    case, _ = archive_case()
    data = gen.gen_2to1(150000, 81)
    obj = archive.encode_object(block.compress_object(data))
    second = 8 + archive.header_fields(obj)[0]
    altered = bytearray(obj)
    altered[second + 8 + archive.D_CRC] ^= 1
    broken = case.store(data, 0, 0, tier=2, obj=bytes(altered), fmt=1)
    good = case.store(data, 0, 0, tier=2, fmt=1)
    case.get(0, broken, len(data))
    case.get(0, good, len(data), erase=0b100001)
    aux = case.migrate(0, broken, len(data))
    case.doorbell(0)
    first, second_get, moved = case.dev.completions
    assert first.status == tier.ST_DATA_CORRUPT and "kinds [10]" in first.note
    assert second_get.status == 0 and second_get.source == data
    assert moved.status == tier.ST_DATA_CORRUPT
    assert case.dev.mem.read(aux, 320) == bytes([0xA5]) * 320


@test
def arc_device_migrate():
    # covers: REQ-ARC-070 REQ-ARC-071 REQ-ARC-072
    case, never = archive_case()
    data = gen.gen_logs(200000, 82)
    start = case.record()
    case.put(0, data, record=start)
    coded = case.migrate(0, start, len(data))
    back = case.migrate(0, coded, len(data))
    same = case.migrate(0, coded, len(data))
    other = case.migrate(0, coded, len(data))
    last = case.migrate(0, other, len(data))
    case.get(0, last, len(data))

    def tier_two(on):
        value = 0 if on else never
        case.reg(0x2000 + 16, value & 0xFFFFFFFF)
        case.reg(0x2000 + 20, value >> 32)

    case.doorbell(0, upto=1)
    put = case.dev.completions[0]
    original, original_shards = shards_of(case, start)
    assert original.format == 0 and original.tier == 0

    # to the archive tier of the same profile, then back
    tier_two(True)
    case.doorbell(0, upto=2)
    done = case.dev.completions[1]
    record, shards = shards_of(case, coded)
    stored = archive.encode_object(put.obj)
    assert done.status == 0 and record.format == 1 and record.tier == 2
    assert record.clen == len(stored) < put.clen
    assert struct.unpack_from("<I", done.entry, 12)[0] == len(stored)
    check_stripes(stored, shards, record.crcs[:6], 4, 2, 4096, stripe.cauchy(4, 2))

    tier_two(False)
    case.doorbell(0, upto=3)
    done = case.dev.completions[2]
    record, shards = shards_of(case, back)
    assert done.status == 0 and record.format == 0 and record.tier == 0
    assert shards == original_shards and record.crcs == original.crcs
    assert struct.unpack_from("<I", done.entry, 12)[0] == put.clen

    # between the two archive tiers
    tier_two(True)
    case.doorbell(0, upto=4)
    assert case.dev.completions[3].status == tier.ST_UNCHANGED
    assert case.dev.mem.read(same, 320) == bytes([0xA5]) * 320
    case.reg(0x2000 + 8, 0)
    case.reg(0x2000 + 12, 0)
    tier_two(False)
    case.doorbell(0, upto=5)
    done = case.dev.completions[4]
    record, shards = shards_of(case, other)
    assert done.status == 0 and record.format == 1 and record.tier == 1
    check_stripes(stored, shards, record.crcs[:11], 8, 3, 16384, stripe.cauchy(8, 3))
    tier_two(True)
    case.doorbell(0)
    done = case.dev.completions[5]
    record, shards = shards_of(case, last)
    assert done.status == 0 and record.tier == 2 and record.format == 1
    check_stripes(stored, shards, record.crcs[:6], 4, 2, 4096, stripe.cauchy(4, 2))
    assert case.dev.completions[6].source == data


@test
def arc_migrate_worst_case():
    # covers: REQ-ARC-073
    case = Case("selftest")
    case.profile(0, 4, 2)
    case.pool(0, 24, bufsize=32768)
    case.pool(1, 24)
    never = (1 << 63) - 1
    case.policy(0, [(0, 0, 0, 0), (1, 0, 0, 1), (0, 0, 0, 0), (0, 0, 0, 0)],
                thresholds=(0, 0, never, never))
    case.queue(0)
    case.start()
    data = gen.gen_logs(200000, 83)
    start = case.record()
    case.put(0, data, record=start)
    moved = case.migrate(0, start, len(data))
    case.doorbell(0, upto=1)
    record, _ = shards_of(case, start)
    assert record.format == 1 and record.pool == 1
    assert record.clen <= stripe.max_clen(32768, 4, 4096) < block.worst_case_clen(len(data))

    # back to the LZ4 tier, whose buffers hold the stored clen but not the worst case
    case.reg(0x2000 + 8, never & 0xFFFFFFFF)
    case.reg(0x2000 + 12, never >> 32)
    case.doorbell(0)
    assert case.dev.completions[1].status == tier.ST_TOO_LARGE
    assert case.dev.mem.read(moved, 320) == bytes([0xA5]) * 320


def erasure_patterns(shards, most):
    for count in range(1, most + 1):
        for pattern in itertools.combinations(range(shards), count):
            yield sum(1 << index for index in pattern)


def zero_pivot(matrix):
    """Gauss-Jordan without row exchange meets a zero pivot."""
    rows = [list(row) for row in matrix]
    for column in range(len(rows)):
        pivot = rows[column][column]
        if pivot == 0:
            return True
        scale = stripe.gf_inv(pivot)
        rows[column] = [int(stripe.MUL[scale][value]) for value in rows[column]]
        for other in range(len(rows)):
            factor = rows[other][column]
            if other != column and factor:
                rows[other] = [value ^ int(stripe.MUL[factor][lead])
                               for value, lead in zip(rows[other], rows[column])]
    return False


def solve_from_survivors(coef, k, erased, result, data, parity):
    """Erased data shards from the chosen rows and the survivor set alone, or None if singular."""
    field = lrc.gf()
    rows = lrc.bits(result["rows"])
    survivors = result["survivors"]
    assert all(survivors >> (k + r) & 1 for r in rows)
    read = [survivors >> j & 1 for j in range(k)]
    known = np.array([[coef[r][j] * read[j] for j in range(k)] for r in rows], dtype=np.uint8)
    products = field(known)[:, :, np.newaxis] * field(data)[np.newaxis, :, :]
    right = field(parity[rows]) + np.add.reduce(products, axis=1)
    matrix = field(np.array(lrc.system(coef, k, erased, result["rows"]), dtype=np.uint8))
    try:
        solution = np.linalg.solve(matrix, right)
    except np.linalg.LinAlgError:
        return None
    lost = lrc.bits(erased & ((1 << k) - 1))
    return {j: np.array(solution[t], dtype=np.uint8) for t, j in enumerate(lost)}


@test
def lrc_plan_against_galois():
    k, m, l = 12, 4, 2
    coef = lrc.lrc_matrix(k, m, l)
    support = lrc.supports(coef, k)
    assert support == [0x03F, 0xFC0, 0xFFF, 0xFFF]
    field = lrc.gf()
    rng = gen.Rng(77)
    data = np.frombuffer(rng.bytes(k * 32), dtype=np.uint8).reshape(k, 32)
    parity = np.array(field(np.array(coef, dtype=np.uint8)) @ field(data), dtype=np.uint8)
    counts = {"OK": 0, "UNRECOVERABLE": 0, "SINGULAR": 0}
    rebuilds = covered = step_order_zero = index_order_zero = index_order_any = 0
    singular_by_size = [0] * 5
    singular_patterns = []
    for erased in erasure_patterns(k + m, 4):
        result = lrc.plan(k, m, l, support, erased)
        lost = erased & ((1 << k) - 1)
        usable = [r for r in range(m) if not erased >> (k + r) & 1 and support[r] & lost]
        leftover = lost & ~sum(1 << shard for _, shard in result["repairs"])
        globals_left = sum(not erased >> (k + r) & 1 for r in range(l, m))
        if result["outcome"] == lrc.UNRECOVERABLE:
            # too few rows hold an erased shard, so no choice of rows could rebuild them
            assert len(usable) < bin(lost).count("1"), hex(erased)
            remaining = lrc.system(coef, k, erased, sum(1 << r for r in usable))
            if remaining:
                assert np.linalg.matrix_rank(field(np.array(remaining, dtype=np.uint8))) < \
                    bin(lost).count("1")
            assert result["rows"] == result["survivors"] == 0
            counts["UNRECOVERABLE"] += 1
            continue
        assert not result["survivors"] & erased
        assert result["survivors"] >> k == result["rows"]
        assert bin(result["rows"]).count("1") == bin(lost).count("1")
        for row, shard in result["repairs"]:
            assert row < l and support[row] & lost == 1 << shard
        if not lost:
            assert result["rows"] == result["survivors"] == 0
            counts["OK"] += 1
            continue
        rebuilt = solve_from_survivors(coef, k, erased, result, data, parity)
        is_singular = lrc.singular(coef, k, erased, result["rows"])
        assert is_singular == (rebuilt is None), hex(erased)
        if is_singular:
            # every row that holds an erased shard is chosen, so no other choice would solve it
            assert sum(1 << r for r in usable) == result["rows"], hex(erased)
            assert bin(leftover).count("1") > globals_left, hex(erased)
            counts["SINGULAR"] += 1
            singular_by_size[bin(erased).count("1")] += 1
            singular_patterns.append(erased)
            continue
        for j, values in rebuilt.items():
            assert np.array_equal(values, data[j]), (hex(erased), j)
        covered += bin(leftover).count("1") <= globals_left
        counts["OK"] += 1
        rebuilds += 1
        index_order = lrc.system(coef, k, erased, result["rows"])
        chosen = [row for row, _ in result["repairs"]]
        chosen += [r for r in list(range(l, m)) + list(range(l))
                   if result["rows"] >> r & 1 and r not in chosen]
        step_order = [[coef[r][j] for j in lrc.bits(lost)] for r in chosen]
        step_order_zero += step_order[0][0] == 0
        index_order_zero += index_order[0][0] == 0
        index_order_any += zero_pivot(index_order)
    total = sum(counts.values())
    print(f"      LRC(12,2,2), {total} patterns of 1 to 4 erasures: OK {counts['OK']} "
          f"({rebuilds} with a rebuild), UNRECOVERABLE {counts['UNRECOVERABLE']}, "
          f"SINGULAR {counts['SINGULAR']}")
    print(f"      {covered} rebuilds leave no more shards than surviving global rows")
    print(f"      zero first pivot: {step_order_zero} in the order rows are chosen, "
          f"{index_order_zero} in row index order; a zero pivot in some column in row index "
          f"order: {index_order_any}")
    print("      singular: " + " ".join(
        "{" + ",".join(str(i) for i in lrc.bits(p)) + "}" for p in singular_patterns))
    assert total == 2516
    assert counts == {"OK": 2251, "UNRECOVERABLE": 252, "SINGULAR": 13} and rebuilds == 2236
    assert covered == 1044
    assert singular_by_size == [0, 0, 0, 0, 13]
    assert (1 << 0 | 1 << 1 | 1 << 6 | 1 << 7) in singular_patterns
    assert (step_order_zero, index_order_zero, index_order_any) == (588, 374, 890)


@test
def lrc_plan_keeps_reed_solomon():
    for k, m in ((4, 2), (8, 3), (8, 4), (12, 4), (16, 4), (1, 2)):
        coef = stripe.replication(m) if k == 1 else stripe.cauchy(k, m)
        support = lrc.supports(coef, k)
        without_data = 0
        for erased in erasure_patterns(k + m, 4):
            result = lrc.plan(k, m, 0, support, erased)
            if bin(erased).count("1") > m:
                assert result["outcome"] == lrc.UNRECOVERABLE, (k, m, hex(erased))
                continue
            assert result["outcome"] == lrc.OK and not result["repairs"]
            if not erased & ((1 << k) - 1):
                assert result["rows"] == result["survivors"] == 0
                without_data += 1
                continue
            lowest = readpath.survivors(erased, k, m)
            assert result["survivors"] == sum(1 << i for i in lowest), (k, m, hex(erased))
        assert without_data == sum(len(list(itertools.combinations(range(m), n)))
                                   for n in range(1, min(m, 4) + 1))


@test
def lrc_plan_cases():
    k, m = 12, 4
    local = [0x03F, 0xFC0, 0xFFF, 0xFFF]

    # rows 0 and 1 shaped as local rows but counted as global: the rows that hold a shard
    coef = lrc.lrc_matrix(k, m, 2)
    for l, rows in ((0, 0b0101), (1, 0b1100), (2, 0b1100)):
        result = lrc.plan(k, m, l, local, 0b11)
        assert result["outcome"] == lrc.OK and result["rows"] == rows, l
        assert not lrc.singular(coef, k, 0b11, result["rows"])
    assert lrc.singular(coef, k, 0b11, 0b0011)

    # a lost data shard reads its group and the local parity, 6 units
    result = lrc.plan(k, m, 2, local, 1 << 3)
    assert result["repairs"] == [(0, 3)] and result["rows"] == 0b0001
    assert result["survivors"] == 0x3F & ~(1 << 3) | 1 << 12
    assert bin(result["survivors"]).count("1") == 6

    # ties go to the lower local row, and its twin is not used again
    result = lrc.plan(8, 3, 2, [0x0F, 0x03, 0xFF], 1 << 1)
    assert result["repairs"] == [(0, 1)] and result["rows"] == 0b001
    result = lrc.plan(8, 3, 2, [0x0F, 0x03, 0xFF], 1 << 1 | 1 << 8)
    assert result["repairs"] == [(1, 1)] and result["rows"] == 0b010

    # the first pivot of E = {0, 1, 6} is zero while the system is invertible
    erased = 1 << 0 | 1 << 1 | 1 << 6
    result = lrc.plan(k, m, 2, local, erased)
    assert result["repairs"] == [(1, 6)] and result["rows"] == 0b1110
    assert lrc.system(coef, k, erased, result["rows"])[0] == [0, 0, 1]
    assert not lrc.singular(coef, k, erased, result["rows"])

    # RS(16,4) rewritten as LRC(12,2,2): columns 12 to 15 keep their coefficients
    stale = [row + [stripe.gf_inv((16 + r) ^ j) for j in range(12, 16)]
             for r, row in enumerate(coef)]
    assert lrc.supports(stale, 16)[0] == 0xF03F and lrc.supports(stale, k) == local
    assert lrc.outcome(stale, k, m, 2, 1 << 3)["survivors"] == 0x3F & ~(1 << 3) | 1 << 12

    # shards in no row, and too few rows once parity is lost
    assert lrc.plan(k, m, 2, [0x03F, 0xFC0, 0x0FF, 0x0FF], 1 << 10 | 1 << 11)["outcome"] == \
        lrc.UNRECOVERABLE
    assert lrc.plan(k, m, 2, local, 1 << 0 | 1 << 1 | 1 << 14 | 1 << 15)["outcome"] == \
        lrc.UNRECOVERABLE


def lrc_case():
    case = Case("selftest")
    case.profile(0, 12, 4, l=2)
    case.profile(1, 8, 3)
    case.profile(2, 4, 1, l=2)
    case.pool(0, 40)
    case.pool(1, 40)
    never = (1 << 63) - 1
    case.policy(0, (0, 0, 0))
    case.policy(1, (0, 2, 0))
    case.policy(2, [(0, 0, 0), (1, 1, 0), (1, 1, 0), (1, 1, 0)], thresholds=(0, 1, never, never))
    case.queue(0)
    case.start()
    return case


@test
def lrc_device_registers():
    case = lrc_case()
    device = case.dev
    assert device.read_reg(0x4000) == 0x0002040C and device.read_reg(0x4100) == 0x00000308
    assert [device.read_reg(0x4040 + 16 * r + 4 * i) for r in range(4) for i in range(4)] == [
        0x01010101, 0x00000101, 0, 0, 0, 0x01010000, 0x01010101, 0,
        0x965DAA3D, 0x98DD9DAD, 0xBA7AA747, 0, 0x5D963DAA, 0xDD98AD9D, 0x7ABA47A7, 0]
    assert device.profiles[0].valid and not device.profiles[2].valid

    # a tier entry naming a profile with l above m is invalid
    case.put(0, gen.gen_2to1(5000, 90), policy=1)
    case.doorbell(0)
    assert case.dev.completions[0].status == tier.ST_INVALID


@test
def lrc_device_put_get():
    case = lrc_case()
    data = gen.gen_2to1(150000, 91)
    record = case.record()
    case.put(0, data, record=record)
    stored_record = case.store(data, 0, 0)
    stored = readpath.Record.unpack(case.dev.mem.read(stored_record, 320))
    shards = [case.dev.mem.read(h, n) for h, n in zip(stored.handles, stored.lengths())]
    case.poke(stored.handles[7] + 100, bytes([shards[7][100] ^ 0xFF]))
    local = 0x3F & ~(1 << 3) | 1 << 12
    plans = [(0, 0, 1 << 7, 0xFC0 & ~(1 << 7) | 1 << 13),
             (1 << 3, 0, 1 << 3 | 1 << 7, local | 0xFC0 & ~(1 << 7) | 1 << 13),
             (0b11000011, tier.ST_SINGULAR, 0b11000011, 0xF3C | 0xF << 12),
             (1 << 0 | 1 << 1 | 1 << 12, 0, 1 << 0 | 1 << 1 | 1 << 7 | 1 << 12,
              0xF7C | 0b1110 << 12),
             (1 << 6 | 1 << 8 | 1 << 14, tier.ST_UNRECOVERABLE, 0b111 << 6 | 1 << 14, 0),
             (1 << 0 | 1 << 1 | 1 << 14 | 1 << 15, tier.ST_UNRECOVERABLE,
              1 << 0 | 1 << 1 | 1 << 7 | 1 << 14 | 1 << 15, 0),
             (1 << 12, 0, 1 << 7 | 1 << 12, 0xFC0 & ~(1 << 7) | 1 << 13)]
    for erase, _, _, _ in plans:
        case.get(0, stored_record, len(data), erase=erase)
    case.doorbell(0)

    # the PUT's record and parity
    put = case.dev.completions[0]
    assert put.status == 0 and put.placement.l == 2
    raw = case.dev.mem.read(record, 320)
    assert raw[33] == 2 and raw[2:4] == bytes([12, 4])
    written = readpath.Record.unpack(raw)
    put_shards = [case.dev.mem.read(h, n) for h, n in zip(written.handles, written.lengths())]
    check.check_columns(put_shards, lrc.lrc_matrix(12, 4, 2), 12, 4)
    put_shards[5] = bytes([put_shards[5][0] ^ 1]) + put_shards[5][1:]
    try:
        check.check_columns(put_shards, lrc.lrc_matrix(12, 4, 2), 12, 4)
    except AssertionError:
        pass
    else:
        raise AssertionError("a changed data byte passes the column check")

    # the rebuild reads only the survivor set
    coef = case.dev.profiles[0].matrix()
    for erased in (1 << 3, 1 << 0 | 1 << 1 | 1 << 6, 1 << 2 | 1 << 12, 1 << 9 | 1 << 10 | 1 << 15):
        plan = readpath.repair_plan(stored, coef, erased)
        assert plan["outcome"] == lrc.OK, hex(erased)
        survivors = {i: shards[i] for i in lrc.bits(plan["survivors"])}
        data_shards, rebuilt = readpath.rebuild(stored, coef, erased, survivors, plan["rows"])
        assert rebuilt == lrc.bits(erased & 0xFFF)
        assert all(data_shards[j] == shards[j] for j in rebuilt), hex(erased)

    # named and CRC-failed erasures, singular and unrecoverable patterns
    for done, (erase, status, erased, survivors) in zip(case.dev.completions[1:], plans):
        assert done.status == status, (hex(erase), done.status)
        assert struct.unpack_from("<Q", done.entry, 16)[0] == erased | survivors << 32, hex(erase)
        if status == 0:
            assert done.source == data

    # a profile whose l no longer matches the record
    case = lrc_case()
    record = case.store(data, 0, 0)
    case.get(0, record, len(data), erase=1 << 3)
    case.scrub(0, record, len(data), 4)
    case.migrate(0, record, len(data))
    case.reg(0x4000, 0x0001040C)
    case.doorbell(0)
    assert [done.status for done in case.dev.completions] == [tier.ST_INVALID] * 3


@test
def lrc_device_migrate():
    case = lrc_case()
    data = gen.gen_2to1(200000, 92)
    source = case.store(data, 0, 0, policy=2)
    assert case.dev.mem.read(source, 64)[33] == 2
    targets = [case.migrate(0, source, len(data), erase=0b11000011),
               case.migrate(0, source, len(data), erase=1 << 0 | 1 << 1 | 1 << 14 | 1 << 15),
               case.migrate(0, source, len(data), erase=1 << 0 | 1 << 6)]
    case.doorbell(0)
    singular, unrecoverable, moved = case.dev.completions
    assert singular.status == tier.ST_SINGULAR and singular.tried == 1 in case.dev.returned
    assert unrecoverable.status == tier.ST_UNRECOVERABLE and unrecoverable.placement is None
    assert moved.status == 0
    assert struct.unpack_from("<Q", moved.entry, 16)[0] == 8 | 3 << 8 | 0b1000001 << 32
    record = readpath.Record.unpack(case.dev.mem.read(targets[2], 320))
    assert (record.profile, record.k, record.m, record.l) == (1, 8, 3, 0)
    for target in targets[:2]:
        assert case.dev.mem.read(target, 320) == bytes([0xA5]) * 320

GOLDEN = {}


def main():
    golden_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "golden.txt")
    with open(golden_path) as handle:
        for line in handle:
            name, value = line.split()
            GOLDEN[name] = int(value, 16)
    passed = failed = 0
    for function in TESTS:
        try:
            function()
            passed += 1
            print(f"pass  {function.__name__}")
        except Exception:
            failed += 1
            print(f"FAIL  {function.__name__}")
            traceback.print_exc()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
