"""GET and SCRUB scenarios for the top-level testbench, built on the device model."""

import os
import struct
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from enmodel import archive, gen  # noqa: E402
from enmodel.block import HEADER_BYTES, compress_object, crc32c, parse_object  # noqa: E402
from enmodel.case import STORE_REGION, Case  # noqa: E402
from enmodel.lz4fmt import offset_positions  # noqa: E402
from enmodel.readpath import Record  # noqa: E402
from enmodel.stripe import UNIT_BYTES, gf_inv, replication, shard_lengths  # noqa: E402
from put_cases import KINDS, mixed, search_length  # noqa: E402

GET_QUEUE = 1

# tier 1 thresholds that every object's age has passed, and that none reaches
PASSED = 1
NEVER = (1 << 63) - 1


def shards_of(mask):
    return sum(1 << i for i in mask)


def put_then_get(case, objects, queue=0):
    """PUTs of (data, policy) on queue, with their record addresses returned."""
    records = []
    for data, policy in objects:
        record = case.record()
        case.put(queue, data, policy=policy, record=record)
        case.originals[record] = bytes(data)
        records.append(record)
    return records


def record_of(case, address):
    return Record.unpack(case.dev.mem.read(address, 320))


def corrupt_shard(case, record, shard, offset, after_image=False):
    """Flips one byte of a stored shard."""
    address = record.handles[shard] + offset
    value = bytes([case.dev.mem.read(address, 1)[0] ^ 0x5C])
    if after_image:
        case.rewrite(address, value)
    else:
        case.poke(address, value)


# clean
def get_clean():
    case = Case("get_clean", "a GET of every PUT profile and unit returns the original bytes")
    profiles = [(4, 2), (8, 3), (16, 4), (6, 0), (3, 1)]
    for index, (k, m) in enumerate(profiles):
        case.profile(index, k, m)
    case.profile(5, 1, 2, replication(2))
    case.pool(0, 240)
    policy = 0
    objects = []
    seed = 3000
    for profile in (0, 1):
        for unit in (0, 1, 2):
            case.policy(policy, (0, profile, unit))
            for length in ((4097, 70001), (100, 200000), (65536, 150001))[unit]:
                objects.append((mixed(length, seed), policy))
                seed += 1
            policy += 1
    for profile, unit, length in ((2, 2, 150000), (3, 0, 90000), (4, 1, 40000)):
        case.policy(policy, (0, profile, unit))
        objects.append((mixed(length, seed), policy))
        seed += 1
        policy += 1
    case.policy(policy, (0, 0, 0), small=4096, repl=5)
    objects.append((mixed(3000, seed), policy))
    objects.append((mixed(1, seed + 1), policy))
    policy += 1

    # compressed lengths on a stripe boundary and one byte past it
    for k, profile, unit in ((4, 0, 0), (8, 1, 1)):
        case.policy(policy, (0, profile, unit))
        stripe = k * UNIT_BYTES[unit]
        for target in (2 * stripe, 2 * stripe + 1) if k == 4 else (stripe, stripe + 1):
            objects.append((search_length(target, seed), policy))
            seed += 1
        policy += 1
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    records = put_then_get(case, objects)

    layouts = [None, [(5, 1000), (3, 4095), (7, 20000)], [(1, 1), (63, 63), (2, 65)],
               [(3, 70001)], [(11, 4096), (13, 777)]]
    for index, ((data, _), record) in enumerate(zip(objects, records)):
        layout = layouts[index % len(layouts)]
        destination = case.destination(len(data), layout, spare=index % 3 == 2)
        case.get(GET_QUEUE, record, len(data), destination)
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    return case


# degraded
def coded_setup(case, codes, buffers=0):
    """Profiles from (k, m) pairs, an optional pool 0, and queues 0 and 1."""
    for index, (k, m) in enumerate(codes):
        case.profile(index, k, m)
    if buffers:
        case.pool(0, buffers)
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()


def get_degraded():
    case = Case("get_degraded", "named and CRC-failed erasures of data and parity shards")
    codes = [(4, 2), (8, 3), (12, 4)]
    coded_setup(case, codes)
    named = {
        0: [[0], [1, 5], [4, 5], [0, 3], [2, 19]],
        1: [[2], [0, 7, 9], [8, 9, 10], [1, 2], [10]],
        2: [[0, 1, 2, 3], [5, 12, 13, 15], [11], [0, 14], [3, 7, 11]],
    }
    failed = {
        0: [[1], [0, 4]],
        1: [[3], [0, 6], [2, 8, 10]],
        2: [[6], [0, 6], [3, 12, 15], [2, 4, 9, 13]],
    }
    units = {0: 0, 1: 1, 2: 0}
    lengths = {0: 80000, 1: 140000, 2: 200000}
    seed = 3100
    gets = []
    for profile in range(3):
        for erase in named[profile]:
            data = gen.gen_2to1(lengths[profile] + seed % 7, seed)
            record = case.store(data, profile, units[profile])
            gets.append((record, len(data), shards_of(erase)))
            seed += 1
        for bad in failed[profile]:
            data = gen.gen_2to1(lengths[profile] - seed % 5, seed)
            record = case.store(data, profile, units[profile])
            stored = record_of(case, record)
            for shard in bad:
                corrupt_shard(case, stored, shard, 64 * shard + 3)
            gets.append((record, len(data), 0))
            seed += 1

    # a named erasure beside a failing shard
    data = gen.gen_2to1(120000, seed)
    record = case.store(data, 1, 2)
    corrupt_shard(case, record_of(case, record), 9, 100)
    gets.append((record, len(data), shards_of([4])))
    for record, length, erase in gets:
        case.get(GET_QUEUE, record, length, case.destination(length, [(3, 50001)]), erase=erase)
    case.doorbell(GET_QUEUE)
    return case


def get_unrecoverable():
    case = Case("get_unrecoverable", "m + 1 lost shards complete UNRECOVERABLE, nothing written")
    coded_setup(case, [(4, 2), (8, 3), (6, 0)])
    seed = 3200
    gets = []
    for profile, unit, bad, erase in ((0, 0, [0, 2, 5], []), (1, 1, [1, 4, 8, 10], []),
                                      (1, 2, [3], [0, 9, 10]), (0, 1, [], [1, 2, 3]),
                                      (2, 0, [4], [])):
        data = mixed(90000 + 1000 * profile, seed)
        record = case.store(data, profile, unit)
        stored = record_of(case, record)
        for shard in bad:
            corrupt_shard(case, stored, shard, 7)
        gets.append((record, len(data), shards_of(erase)))
        seed += 1

        # the next GET is good
        data = mixed(30000, seed)
        gets.append((case.store(data, profile, unit), len(data), 0))
        seed += 1
    for record, length, erase in gets:
        case.get(GET_QUEUE, record, length, case.destination(length, [(5, 20000)]), erase=erase)
    case.doorbell(GET_QUEUE)
    return case


# profile reload
def reload_coefficients(k, m):
    """Another Cauchy matrix: x_r = 100 + r, y_j = j."""
    return [[gf_inv((100 + r) ^ j) for j in range(k)] for r in range(m)]


def get_reload():
    case = Case("get_reload", "a profile reloaded between two degraded GETs with one pattern")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    case.pool(0, 64)
    case.policy(0, (0, 0, 0))
    case.policy(1, (0, 1, 2))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    objects = [(gen.gen_2to1(300000, 3301), 1), (gen.gen_2to1(120000, 3300), 0)]
    records = put_then_get(case, objects)
    patterns = [shards_of([2, 5, 7]), shards_of([0, 1])]
    for _ in range(2):
        for (data, _), record, erase in zip(objects, records, patterns):
            case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(9, 40000)]),
                     erase=erase)
    case.doorbell(0)
    case.wait_cq(0)

    # profile writes refused while a GET of the profile runs, once its record has been read
    case.doorbell(GET_QUEUE, 1)
    case.wait(0x00C, 0x1F, 1)
    case.wait_reads(4)
    case.refused(0x4100, 4 | (2 << 8))
    case.refused(0x4140, 0x01020304)
    case.check(0x4100, 0x71F, 8 | (3 << 8))
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)

    # new coefficients, and the parity and record rewritten to match
    for profile, (k, m) in ((0, (4, 2)), (1, (8, 3))):
        case.profile(profile, k, m, reload_coefficients(k, m))
    for record in records:
        case.restore(record, object_bytes(case, record_of(case, record)))
    case.doorbell(GET_QUEUE, 4)
    return case


def get_profile_busy():
    case = Case("get_profile_busy", "profile writes refused from the fetch of a GET of the profile")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    data = gen.gen_2to1(300000, 3350)
    record = case.store(data, 1, 2)
    case.get(GET_QUEUE, record, len(data), erase=shards_of([2, 5, 7]))
    case.get(GET_QUEUE, record, len(data), erase=shards_of([2, 5, 7]))

    # the record is not read yet when the writes arrive
    case.doorbell(GET_QUEUE, 1)
    case.wait(0x00C, 0x1F, 1)
    case.refused(0x4100, 4 | (2 << 8))
    case.refused(0x4140, 0x01020304)
    case.check(0x4100, 0x71F, 8 | (3 << 8))
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)
    case.doorbell(GET_QUEUE, 2)
    return case


def object_bytes(case, record):
    """The compressed object held by the data shards of a record."""
    unit = UNIT_BYTES[record.unit]
    lengths = shard_lengths(record.clen, record.k, unit)
    data = [case.dev.mem.read(record.handles[j], lengths[j]) for j in range(record.k)]
    obj = bytearray()
    stripe = record.k * unit
    for x in range(0, record.clen, unit):
        s, y = divmod(x, stripe)
        take = min(unit, record.clen - x)
        obj += data[y // unit][s * unit:s * unit + take]
    return bytes(obj)


# corrupt objects
def header_offsets(obj):
    offsets, position = [], 0
    for block in parse_object(obj):
        offsets.append(position)
        position += HEADER_BYTES + block["slen"]
    return offsets


def set_bytes(obj, position, value):
    obj = bytearray(obj)
    obj[position:position + len(value)] = value
    return bytes(obj)


def header_bits(block, bits):
    def change(obj):
        position = header_offsets(obj)[block]
        word = struct.unpack_from("<Q", obj, position)[0] | bits
        return set_bytes(obj, position, struct.pack("<Q", word))
    return change


def first_offset(value):
    def change(obj):
        position = HEADER_BYTES + offset_positions(parse_object(obj)[0]["payload"])[0]
        return set_bytes(obj, position, struct.pack("<H", value))
    return change


def truncated(obj):
    position = header_offsets(obj)[-1]
    word = struct.unpack_from("<Q", obj, position)[0]
    return set_bytes(obj, position, struct.pack("<Q", word - 3))[:-3]


def block_crc(obj):
    position = header_offsets(obj)[2] + 4
    return set_bytes(obj, position, bytes([obj[position] ^ 0x01]))


def trailing(obj):
    return obj + bytes(5)


def get_corrupt():
    case = Case("get_corrupt", "corrupt headers, blocks, CRCs and rebuilt shards: DATA_CORRUPT")
    case.profile(0, 4, 2)
    case.pool(0, 128)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()

    # reserved bits, raw flag, offset zero, offset too far, payload short, block CRC, trailing
    kinds = [header_bits(1, 1 << 20), header_bits(2, 1 << 31), first_offset(0),
             first_offset(0xFFFF), truncated, block_crc, trailing, "length", "rebuilt"]
    objects = []
    for index, kind in enumerate(kinds):
        length = 50000 if kind == "length" else 140000 + 17 * index
        objects.append((gen.gen_2to1(length, 3400 + index), 0))
        objects.append((mixed(40000 + 999 * index, 3450 + index), 0))
    records = put_then_get(case, objects)
    for index, (data, _) in enumerate(objects):
        kind = kinds[index // 2] if index % 2 == 0 else None
        length = len(data) - 10 if kind == "length" else len(data)
        erase = shards_of([0]) if kind == "rebuilt" else 0
        case.get(GET_QUEUE, records[index], length, case.destination(length, [(1, 30000)]),
                 erase=erase)

    # records that fail their checks: version, k, m, unit code, len, clen and profile
    data = mixed(20000, 3490)
    for offset, value in ((0, b"\x02"), (2, b"\x00"), (3, b"\x05"), (6, b"\x03"), (8, bytes(8)),
                          (16, bytes(8)), (1, b"\x01")):
        record = case.store(data, 0, 0)
        case.poke(record + offset, value)
        case.get(GET_QUEUE, record, len(data))
    case.get(GET_QUEUE, case.store(data, 0, 0), len(data))
    case.doorbell(0)
    case.wait_cq(0)

    for index, kind in enumerate(kinds):
        record = records[2 * index]
        stored = record_of(case, record)
        if kind == "length":
            stored.length -= 10
            case.rewrite(record, stored.pack())
        elif kind == "rebuilt":
            # parity unit and its CRC changed together, so only the rebuilt shard 0 mismatches
            address = stored.handles[4] + 200
            case.rewrite(address, bytes([case.dev.mem.read(address, 1)[0] ^ 0xFF]))
            stored.crcs[4] = crc32c(case.dev.mem.read(stored.handles[4], stored.lengths()[4]))
            case.rewrite(record, stored.pack())
        else:
            case.restore(record, kind(object_bytes(case, stored)))
    case.doorbell(GET_QUEUE)
    return case


# errors on the memory port
def get_dma_err():
    case = Case("get_dma_err", "SLVERR and DECERR on shard reads, lists and destination writes")
    coded_setup(case, [(4, 2), (8, 3)])
    seed = 3500
    objects = []
    for index in range(12):
        profile = index % 2
        data = mixed(60000 + 3001 * index, seed + index)
        objects.append((case.store(data, profile, index % 3), len(data)))

    def shard_line(number, shard, line):
        handle = record_of(case, objects[number][0]).handles[shard]
        return handle + 64 * line, handle + 64 * line + 64

    # shard reads: a data shard, a parity shard, and a named shard that must not be read
    low, high = shard_line(0, 1, 5)
    case.error(low, high, "r", 2)
    low, high = shard_line(2, 4, 0)
    case.error(low, high, "r", 3)
    low, high = shard_line(4, 2, 1)
    case.error(low, high, "r", 2)
    plan = [(0, {}), (1, {}), (2, {}), (3, {}), (4, {"erase": shards_of([2])})]

    # destination writes and lists
    sgl, count = case.destination(objects[5][1], [(3, 9000)])
    first = case.dev.mem.read_u64(sgl + 16)
    case.error(first + 128, first + 192, "w", 3)
    plan.append((5, {"destination": (sgl, count)}))
    plan.append((6, {}))
    sgl, count = case.destination(objects[7][1], [(0, 4000)])
    case.error(sgl + 64, sgl + 128, "r", 2)
    plan.append((7, {"destination": (sgl, count)}))
    plan.append((8, {}))
    short = case.destination(objects[9][1] - 100)
    plan.append((9, {"destination": short}))
    plan.append((10, {}))
    sgl, count = case.destination(objects[11][1], [(7, 5000)])
    last = case.dev.mem.read_u64(sgl + 16 * (count - 1))
    case.error(last, last + 64, "w", 2)
    plan.append((11, {"destination": (sgl, count)}))
    plan.append((1, {}))
    for number, options in plan:
        record, length = objects[number]
        case.get(GET_QUEUE, record, length, **options)
    case.doorbell(GET_QUEUE)
    return case


# reset
def get_reset():
    case = Case("get_reset", "reset while a degraded GET runs, then a PUT and a GET")
    case.profile(0, 8, 3)
    case.pool(0, 64)
    case.policy(0, (0, 0, 2))
    case.queue(0)
    case.start()
    small = mixed(5000, 3600)
    large = gen.gen_2to1(400000, 3601)
    first = case.store(small, 0, 2)
    second = case.store(large, 0, 2)
    case.get(0, first, len(small))
    case.get(0, second, len(large), case.destination(len(large), [(3, 70000)]),
             erase=shards_of([0, 2]))
    data = mixed(90000, 3602)
    record = case.record()
    case.put(0, data, record=record)
    case.originals[record] = data
    case.get(0, record, len(data), case.destination(len(data), [(1, 33333)]),
             erase=shards_of([1, 9]))
    case.doorbell(0, 3)
    case.wait_cq(0)
    case.doorbell(0, 4)
    return case


# traffic on several queues
def get_mixed():
    case = Case("get_mixed", "GETs on three queues beside PUTs on a fourth")
    coded_setup(case, [(4, 2), (8, 3)], buffers=160)
    case.policy(0, (0, 0, 1))
    case.policy(1, (0, 1, 0))
    for queue in (2, 3):
        case.queue(queue, weight=queue)
    seed = 3700
    puts = [(mixed(30000 + 20011 * index, seed + index), index % 2) for index in range(4)]
    records = put_then_get(case, puts)
    later = [(mixed(50000 + 7777 * index, seed + 10 + index), index % 2) for index in range(4)]
    put_then_get(case, later)
    for queue in (1, 2):
        for index in range(4):
            data = gen.gen_2to1(40000 + 15000 * index + queue, seed + 20 + 4 * queue + index)
            profile = (index + queue) % 2
            record = case.store(data, profile, index % 3)
            erase = shards_of([index, 4 + queue]) if index % 2 else 0
            case.get(queue, record, len(data), case.destination(len(data), [(queue, 12345)]),
                     erase=erase)
    for index in range(2):
        data = gen.gen_2to1(90000 + 10000 * index, seed + 40 + index)
        record = case.store(data, index, 0)
        corrupt_shard(case, record_of(case, record), 4 + 4 * index, 4096 + 64 * index)
        case.scrub(2, record, len(data), 4)
    for index, ((data, _), record) in enumerate(zip(puts, records)):
        case.get(3, record, len(data), case.destination(len(data), [(5, 8191)]),
                 erase=shards_of([index % 3]))
    case.doorbell(0, 4)
    case.doorbell(1)
    case.doorbell(2)
    case.wait_cq(0)
    case.doorbell(0)
    case.doorbell(3)
    return case


# scrub
def top_scrub():
    case = Case("scrub", "scrub reports of parity, data and CRC failures")
    coded_setup(case, [(4, 2), (8, 3)])
    unit = UNIT_BYTES[0]
    seed = 3800

    def stored(profile, length, code_unit=0):
        nonlocal seed
        data = gen.gen_2to1(length, seed)
        seed += 1
        return case.store(data, profile, code_unit), len(data)

    scrubs = []

    # clean
    scrubs.append(stored(0, 180000) + (4,))

    # one stripe with a corrupt parity unit, one with a corrupt data unit
    record, length = stored(0, 180000)
    corrupt_shard(case, record_of(case, record), 5, unit + 77)
    scrubs.append((record, length, 4))
    record, length = stored(0, 180000)
    corrupt_shard(case, record_of(case, record), 2, 2 * unit + 9)
    scrubs.append((record, length, 4))

    # more failing stripes than the report holds
    record, length = stored(0, 180000)
    for s in range(4):
        corrupt_shard(case, record_of(case, record), 0, s * unit + 64 * s)
    scrubs.append((record, length, 2))

    # several shards failing their CRC
    record, length = stored(0, 180000)
    for shard, offset in ((1, 5), (4, 3 * unit + 1), (5, 3 * unit + 2)):
        corrupt_shard(case, record_of(case, record), shard, offset)
    scrubs.append((record, length, 8))

    # the padding of the last data unit, and a parity unit of a short stripe
    record, length = stored(1, 150000, 1)
    stored_record = record_of(case, record)
    lengths = stored_record.lengths()
    clen = stored_record.clen
    last = (clen - 1) % (8 * UNIT_BYTES[1]) // UNIT_BYTES[1]
    if clen % 64:
        corrupt_shard(case, stored_record, last, lengths[last] - 1)
    corrupt_shard(case, stored_record, 9, lengths[9] - 5)
    scrubs.append((record, length, 4))
    for record, length, capacity in scrubs:
        case.scrub(GET_QUEUE, record, length, capacity)
    case.doorbell(GET_QUEUE)
    return case


# throughput
def perf_get():
    case = Case("perf_get", "16 degraded GETs of the 1 MiB perf objects, data shards 0 and 5 lost")
    case.profile(0, 8, 3)
    case.queue(GET_QUEUE, size=5)
    case.start()
    for index in range(16):
        data = gen.gen_2to1(1 << 20, 5000 + index)
        record = case.store(data, 0, 2, keep=False)
        case.get(GET_QUEUE, record, len(data), case.destination(len(data), fill=False),
                 erase=shards_of([0, 5]))
    case.doorbell(GET_QUEUE)
    return case


def perf_lrc_get():
    case = Case("perf_lrc_get", "the 16 perf objects stored as LRC(12,2,2) at 16 KiB, read back "
                "with data shard 0 lost on queue 1, then with data shards 0 and 6 on queue 2")
    case.profile(0, 12, 4, l=2)
    case.queue(1, size=5)
    case.queue(2, size=5)
    case.start()
    stored = []
    for index in range(16):
        data = gen.gen_2to1(1 << 20, 5000 + index)
        stored.append((case.store(data, 0, 2, keep=False), len(data)))
    for queue, lost in ((1, [0]), (2, [0, 6])):
        for record, length in stored:
            case.get(queue, record, length, case.destination(length, fill=False),
                     erase=shards_of(lost))

    # the second window opens once the first has completed
    case.doorbell(1)
    case.wait_cq(1)
    case.doorbell(2)
    return case


def perf_lrc_reads():
    case = Case("perf_lrc_reads", "the first perf object stored as LRC(12,2,2) and as RS(12,4) "
                "at 16 KiB, each read back with data shard 0 lost and with data shards 0 and 6, "
                "one GET per queue")
    case.profile(0, 12, 4, l=2)
    case.profile(1, 12, 4)
    data = gen.gen_2to1(1 << 20, 5000)
    records = [case.store(data, profile, 2) for profile in (0, 1)]
    gets = [(record, lost) for record in records for lost in ([0], [0, 6])]
    for queue, (record, lost) in enumerate(gets, 1):
        case.queue(queue)
        case.get(queue, record, len(data), case.destination(len(data)), erase=shards_of(lost))
    case.start()
    for queue in range(1, len(gets) + 1):
        if queue > 1:
            case.wait_cq(queue - 1)
        case.doorbell(queue)
    return case


# migrate
def migrate_case(name, text, pools, policies):
    case = Case(name, text)
    case.profile(0, 8, 3)
    case.profile(1, 4, 2)
    case.profile(2, 12, 4)
    for index, (buffers, bufsize) in enumerate(pools):
        case.pool(index, buffers, bufsize)
    for index, (first, second, threshold) in enumerate(policies):
        case.policy(index, [first, second, second, second],
                    thresholds=(0, threshold, NEVER, NEVER))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    return case


def migrate_degraded():
    case = migrate_case("migrate_degraded", "degraded MIGRATEs between RS(8,3) and RS(4,2)",
                        [(8, 1 << 20), (40, 1 << 20), (40, 1 << 20), (60, 1 << 20)],
                        [((0, 0, 2), (1, 1, 0), PASSED), ((0, 1, 1), (2, 0, 2), PASSED),
                         ((0, 0, 2), (1, 1, 0), NEVER), ((3, 1, 1), (3, 1, 1), NEVER)])
    large = gen.gen_2to1(600000, 3900)
    small = mixed(150000, 3901)
    same = mixed(70000, 3902)
    first = case.store(large, 0, 2)
    second = case.store(small, 1, 1, policy=1)
    third = case.store(same, 0, 2, policy=2)
    stored = record_of(case, first)
    for shard in (1, 6):
        corrupt_shard(case, stored, shard, 4096 * shard + 11)
    corrupt_shard(case, record_of(case, second), 5, 99)
    for index in range(4):
        case.put(0, mixed(40000 + 9000 * index, 3910 + index), policy=3)
    targets = [case.migrate(GET_QUEUE, first, len(large), erase=shards_of([3])),
               case.migrate(GET_QUEUE, second, len(small), erase=shards_of([0])),
               case.migrate(GET_QUEUE, third, len(same), erase=shards_of([2]))]
    for target, data in zip(targets[:2], (large, small)):
        case.originals[target] = data
        case.get(GET_QUEUE, target, len(data), case.destination(len(data), [(3, 100000)]))
    case.doorbell(0)
    case.doorbell(GET_QUEUE, 3)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)
    return case


def migrate_too_large():
    case = migrate_case("migrate_too_large", "incompressible RS(8,3) object into RS(4,2) buffers",
                        [(16, 1 << 18), (12, 1 << 18), (12, 1 << 18)],
                        [((0, 0, 2), (1, 1, 2), PASSED), ((0, 0, 2), (2, 1, 0), PASSED)])
    data = gen.gen_random(3 << 19, 4000)
    record = case.store(data, 0, 2)
    fits = gen.gen_random(200000, 4001)
    other = case.store(fits, 0, 2, policy=1)
    case.migrate(GET_QUEUE, record, len(data))
    target = case.migrate(GET_QUEUE, other, len(fits))
    case.originals[target] = fits
    case.get(GET_QUEUE, target, len(fits))
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)
    return case


def migrate_shard_error():
    case = migrate_case("migrate_shard_error", "a new shard write fails after the others",
                        [(16, 1 << 20), (12, 1 << 20), (12, 1 << 20)],
                        [((0, 0, 2), (1, 1, 0), PASSED), ((0, 0, 2), (2, 1, 0), PASSED)])
    data = gen.gen_2to1(300000, 4100)
    record = case.store(data, 0, 2)
    good = gen.gen_2to1(100000, 4101)
    other = case.store(good, 0, 2, policy=1)

    # the last line of the last parity shard in the first buffers of pool 1
    ring = case.dev.pools[1].ring
    handle = case.dev.mem.read_u64(ring + 8 * 5)
    obj_clen = record_of(case, record).clen
    last = shard_lengths(obj_clen, 4, 4096)[0]
    case.error(handle + last - 64, handle + last, "w", 2)
    case.migrate(GET_QUEUE, record, len(data))
    target = case.migrate(GET_QUEUE, other, len(good))
    case.originals[target] = good
    case.get(GET_QUEUE, record, len(data))
    case.get(GET_QUEUE, target, len(good))
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)
    return case


def migrate_unrecover():
    case = migrate_case("migrate_unrecover", "four unrecoverable MIGRATEs into RS(12,4), then PUTs",
                        [(16, 1 << 20), (40, 1 << 20)],
                        [((0, 1, 0), (1, 2, 0), PASSED), ((1, 2, 0), (1, 2, 0), NEVER)])
    records = []
    for index in range(4):
        data = mixed(60000 + 5000 * index, 4200 + index)
        record = case.store(data, 1, 0)
        stored = record_of(case, record)
        for shard in (0, 3, 5):
            corrupt_shard(case, stored, shard, 64 * index + 1)
        records.append((record, len(data)))
    for record, length in records:
        case.migrate(GET_QUEUE, record, length)
    for index in range(2):
        data = mixed(80000 + index, 4210 + index)
        target = case.record()
        case.put(0, data, policy=1, record=target)
        case.originals[target] = data
    case.doorbell(GET_QUEUE)
    case.wait_cq(GET_QUEUE)
    case.doorbell(0)
    return case


def migrate_corrupt():
    case = migrate_case("migrate_corrupt", "a MIGRATE whose rebuilt shard does not match",
                        [(16, 1 << 20), (12, 1 << 20), (12, 1 << 20)],
                        [((0, 0, 2), (1, 1, 0), PASSED), ((0, 0, 2), (2, 1, 0), PASSED)])
    data = gen.gen_2to1(250000, 4300)
    record = case.store(data, 0, 2)
    stored = record_of(case, record)
    corrupt_shard(case, stored, 2, 500)

    # parity row 0 changed with its CRC, so rebuilding shard 2 from it goes wrong
    address = stored.handles[8] + 300
    case.poke(address, bytes([case.dev.mem.read(address, 1)[0] ^ 0x81]))
    stored.crcs[8] = crc32c(case.dev.mem.read(stored.handles[8], stored.lengths()[8]))
    case.poke(record, stored.pack())
    good = gen.gen_2to1(120000, 4301)
    other = case.store(good, 0, 2, policy=1)
    case.migrate(GET_QUEUE, record, len(data))
    target = case.migrate(GET_QUEUE, other, len(good))
    case.originals[target] = good
    case.get(GET_QUEUE, target, len(good))
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)
    return case


def get_singular():
    case = migrate_case("get_singular", "degraded GET and MIGRATE on a profile that is not Cauchy",
                        [(16, 1 << 20), (12, 1 << 20), (12, 1 << 20)],
                        [((0, 1, 1), (1, 0, 2), PASSED)])
    data = gen.gen_2to1(200000, 4400)
    record = case.store(data, 1, 1)
    case.originals[record] = data

    # columns 0 and 1 equal in both parity rows, so shards 0 and 1 cannot be rebuilt together
    coef = [list(row) for row in case.dev.profiles[1].matrix()]
    for row in coef:
        row[1] = row[0]
    case.profile(1, 4, 2, coef)
    case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(3, 100000)]),
             erase=shards_of([0, 1]))
    case.migrate(GET_QUEUE, record, len(data), erase=shards_of([0, 1]))

    # a GET without a rebuild still returns the object, and the next rebuild fails again
    case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(2, 150000)]))
    case.get(GET_QUEUE, record, len(data), case.destination(len(data)), erase=shards_of([1, 0]))
    case.doorbell(GET_QUEUE)
    return case


# one object through the synthesized netlist
def gate_put_get():
    case = Case("gate_put_get", "a PUT, then a GET of the same object with data shard 1 named lost")
    case.profile(0, 4, 2)
    case.pool(0, 16)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    data = mixed(6000, 3950)
    records = put_then_get(case, [(data, 0)])
    destination = case.destination(len(data))
    case.get(GET_QUEUE, records[0], len(data), destination, erase=shards_of([1]))
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    return case


def gate_lrc():
    case = Case("gate_lrc", "an LRC(12,2,2) PUT, then a GET of the same object with data shard 2 "
                "named lost, rebuilt by local row 0")
    case.profile(0, 12, 4, l=2)
    case.pool(0, 20)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    data = gen.gen_random(21000, 3960)
    records = put_then_get(case, [(data, 0)])
    destination = case.destination(len(data))
    case.get(GET_QUEUE, records[0], len(data), destination, erase=shards_of([2]))
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)

    # the raw block fills data shards 0 to 5, so every unit of the local rebuild holds data
    case.run()
    lengths = record_of(case, records[0]).lengths()
    assert all(lengths[:6]) and not any(lengths[6:12])
    survivors = shards_of([0, 1, 3, 4, 5, 12])
    assert case.dev.completions[-1].result == shards_of([2]) | survivors << 32
    return case


# archive tiers
ARCHIVE = 1
ARC_BUSY = 0x01C


def arc_setup(name, text, codes, pools, policies):
    """Profiles, pools of (buffers, bufsize), policies of (tiers, thresholds), queues 0 and 1."""
    case = Case(name, text)
    for index, (k, m) in enumerate(codes):
        case.profile(index, k, m)
    for index, (buffers, bufsize) in enumerate(pools):
        case.pool(index, buffers, bufsize)
    for index, (tiers, thresholds) in enumerate(policies):
        case.policy(index, tiers, thresholds=thresholds)
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    return case


def threshold(case, policy, number, value):
    page = 0x2000 + 0x40 * policy + 8 * number
    case.reg(page, value & 0xFFFFFFFF)
    case.reg(page + 4, value >> 32)


def shorter_stream(payload):
    """Moves the last byte of stream 0 to stream 1, so stream 0 runs short."""
    sizes = list(struct.unpack_from("<12H", payload, archive.D_SLEN))
    sizes[0] -= 1
    sizes[1] += 1
    struct.pack_into("<12H", payload, archive.D_SLEN, *sizes)


def reject(obj, edit):
    """obj with its first archive block's payload changed by edit, the header kept."""
    offset = 0
    for header, payload, _ in archive.frame(obj):
        if archive.header_fields(header)[1]:
            changed = bytearray(payload)
            edit(changed)
            start = offset + HEADER_BYTES
            return obj[:start] + bytes(changed) + obj[start + len(payload):]
        offset += len(header) + len(payload)
    raise ValueError("no archive block")


def arc_get():
    case = arc_setup("arc_get", "archive PUTs read back clean, degraded, with CRC failures and "
                     "with rejected blocks", [(8, 3), (4, 2)], [(200, 1 << 20)],
                     [([(0, 0, 2, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER)),
                      ([(0, 1, 0, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER))])
    kinds = [("2to1", 200000), ("logs", 150000), ("json", 100001), ("sorted", 70000),
             ("column", 65537), ("random", 70000), ("zeros", 100000), ("logs", 1),
             ("logs", 700), ("2to1", 65536)]
    seed = 5200
    objects = []
    for index, (kind, length) in enumerate(kinds):
        objects.append((KINDS[kind](length, seed + index), index % 2))
    records = put_then_get(case, objects)

    # clean, two data shards named, data shards failing their CRC, rejected blocks
    plans = []
    for index, (data, policy) in enumerate(objects):
        plans.append((index, 0, None))
        lost = [0, 2] if policy == 0 else [1, 3]
        plans.append((index, shards_of(lost), None))
    for index in (0, 1, 3):
        plans.append((index, 0, "crc"))
    for index, kind in ((2, "descriptor"), (4, "checksum"), (1, "source"), (0, "short")):
        plans.append((index, 0, kind))
    # stored copies of an object, each with one archive block that the decoder rejects
    edits = {
        "descriptor": lambda p: p.__setitem__(archive.D_ZERO, 1),
        "checksum": lambda p: p.__setitem__(archive.D_CRC, p[archive.D_CRC] ^ 0x20),
        "source": lambda p: p.__setitem__(archive.D_LIT, p[archive.D_LIT] ^ 1),
        "short": shorter_stream,
    }
    for index, erase, damage in plans:
        data, policy = objects[index]
        record = records[index]
        if damage in edits:
            obj = reject(archive.encode_object(compress_object(data)), edits[damage])
            record = case.store(data, policy, (2, 0)[policy], obj=obj, fmt=ARCHIVE)
        case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(7, 40000)]),
                 erase=erase)
    case.doorbell(0)
    case.wait_cq(0)

    # shards failing their CRC are rewritten once the PUTs are out
    case.corrupted = set()
    for index, erase, damage in plans:
        if damage == "crc":
            case.corrupted.add(records[index])
            stored = record_of(case, records[index])
            for shard in (1, stored.k - 1):
                if stored.lengths()[shard]:
                    corrupt_shard(case, stored, shard, 100 + shard, after_image=True)
    case.doorbell(GET_QUEUE)
    return case


def arc_migrate():
    case = arc_setup("arc_migrate", "MIGRATEs from LZ4 to archive and back, and between two "
                     "archive tiers", [(8, 3), (4, 2)],
                     [(48, 1 << 20), (24, 1 << 20), (24, 1 << 20)],
                     [([(0, 0, 2), (1, 1, 0, ARCHIVE), (2, 0, 2, ARCHIVE), (0, 0, 2)],
                       (0, NEVER, NEVER, NEVER))])
    first = (gen.gen_logs(300000, 5300), "logs")
    second = (gen.gen_2to1(200000, 5301), "2to1")
    starts = []
    for data, _ in (first, second):
        record = case.record()
        case.put(0, data, record=record)
        case.originals[record] = data
        starts.append(record)

    # to the archive tier, back to LZ4, and on to the other archive tier
    coded = [case.migrate(GET_QUEUE, starts[0], len(first[0])),
             case.migrate(GET_QUEUE, starts[1], len(second[0]), erase=shards_of([2]))]
    back = case.migrate(GET_QUEUE, coded[0], len(first[0]))
    onward = case.migrate(GET_QUEUE, coded[1], len(second[0]), erase=shards_of([0, 4]))
    for target, (data, _) in zip(coded + [back, onward], (first, second, first, second)):
        case.originals[target] = data
    for target, data in ((back, first[0]), (onward, second[0]), (coded[0], first[0])):
        case.get(GET_QUEUE, target, len(data), case.destination(len(data), [(9, 70000)]),
                 erase=shards_of([1]))

    case.doorbell(0)
    case.wait_cq(0)
    threshold(case, 0, 1, 0)
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    threshold(case, 0, 1, NEVER)
    case.doorbell(GET_QUEUE, 3)
    case.wait_cq(GET_QUEUE)
    threshold(case, 0, 1, 0)
    threshold(case, 0, 2, 0)
    case.doorbell(GET_QUEUE, 4)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)

    # the round trip gives back the shards of the PUT
    original, returned = record_of(case, starts[0]), record_of(case, back)
    assert returned.format == 0 and returned.clen == original.clen
    assert returned.crcs == original.crcs
    for old, new, length in zip(original.handles, returned.handles, original.lengths()):
        assert case.dev.mem.read(old, length) == case.dev.mem.read(new, length)
    assert record_of(case, coded[0]).format == ARCHIVE
    assert record_of(case, onward).tier == 2 and record_of(case, onward).format == ARCHIVE
    return case


def arc_scrub():
    case = arc_setup("arc_scrub", "SCRUB of archive objects, clean and with failing units",
                     [(4, 2), (8, 3)], [(40, 1 << 20)],
                     [([(0, 1, 1, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER))])
    unit = UNIT_BYTES[0]
    scrubs = []
    for index in range(3):
        data = gen.gen_logs(150000 + 1000 * index, 5400 + index)
        record = case.store(data, 0, 0, fmt=ARCHIVE)
        scrubs.append((record, len(data)))
    corrupt_shard(case, record_of(case, scrubs[1][0]), 1, unit + 40)
    corrupt_shard(case, record_of(case, scrubs[2][0]), 5, 2 * unit + 8)
    data = gen.gen_json(200000, 5410)
    record = case.record()
    case.put(0, data, record=record)
    case.originals[record] = data
    for stored, length in scrubs:
        case.scrub(GET_QUEUE, stored, length, 4)
    case.scrub(GET_QUEUE, record, len(data), 4)
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    return case


def arc_dma():
    case = arc_setup("arc_dma", "SLVERR and DECERR inside a block of an archive PUT, GET and "
                     "MIGRATE in each direction", [(4, 2)],
                     [(32, 1 << 20), (16, 1 << 20), (16, 1 << 20), (16, 1 << 20)],
                     [([(0, 0, 0), (1, 0, 0, ARCHIVE), (1, 0, 0, ARCHIVE), (1, 0, 0, ARCHIVE)],
                       (0, PASSED, NEVER, NEVER)),
                      ([(0, 0, 0, ARCHIVE), (2, 0, 0), (2, 0, 0), (2, 0, 0)],
                       (0, PASSED, NEVER, NEVER)),
                      ([(3, 0, 0, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER))])

    # a PUT whose source read fails inside its second block, then a PUT that completes
    source = gen.gen_logs(200000, 5500)
    case.put(0, source, policy=2)
    address = case.dev.mem.read_u64(case.dev.mem.read_u64(case.dev.queues[0].sq + 24))
    case.error(address + 100000, address + 100064, "r", 2)
    data = gen.gen_logs(120000, 5501)
    record = case.record()
    case.put(0, data, policy=2, record=record)
    case.originals[record] = data

    # GETs of an archive object: a shard read and a destination write fail inside a block
    data = gen.gen_logs(180000, 5502)
    stored = case.store(data, 0, 0, policy=1, fmt=ARCHIVE)
    handle = record_of(case, stored).handles[1]
    case.error(handle + 6000, handle + 6064, "r", 3)
    case.get(GET_QUEUE, stored, len(data))
    other = gen.gen_logs(180000, 5503)
    readable = case.store(other, 0, 0, policy=1, fmt=ARCHIVE)
    sgl, count = case.destination(len(other), [(3, 90000)])
    first = case.dev.mem.read_u64(sgl)
    case.error(first + 40000, first + 40064, "w", 2)
    case.get(GET_QUEUE, readable, len(other), (sgl, count))

    # a new shard write fails inside a block, in each direction, then the same MIGRATE again
    plans = [(gen.gen_logs(160000, 5504), 0, 0, 1), (gen.gen_logs(160000, 5505), 1, ARCHIVE, 2)]
    migrated = []
    for data, policy, fmt, pool in plans:
        record = case.store(data, 0, 0, policy=policy, fmt=fmt)
        retry = case.store(data, 0, 0, policy=policy, fmt=fmt)
        ring = case.dev.pools[pool].ring
        handle = case.dev.mem.read_u64(ring + 8 * 2)
        case.error(handle + 8000, handle + 8064, "w", 2 if fmt else 3)
        case.migrate(GET_QUEUE, record, len(data))
        target = case.migrate(GET_QUEUE, retry, len(data))
        case.originals[target] = data
        migrated.append(case.count[GET_QUEUE])
        case.get(GET_QUEUE, target, len(data))

    # en_get fetches the record of its next job while the MIGRATE ahead of it still runs, so
    # each GET of a new record is rung only once its MIGRATE has completed
    case.doorbell(0)
    for upto in migrated:
        case.doorbell(GET_QUEUE, upto)
        case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)
    return case


def arc_drain():
    case = arc_setup("arc_drain", "MIGRATEs into an archive tier that end in their verify pass, "
                     "then PUTs, with the queue drained", [(4, 2), (8, 3)],
                     [(16, 1 << 20), (40, 1 << 20), (60, 1 << 20)],
                     [([(0, 0, 0), (1, 1, 2, ARCHIVE), (1, 1, 2, ARCHIVE), (1, 1, 2, ARCHIVE)],
                       (0, PASSED, NEVER, NEVER)),
                      ([(2, 1, 2, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER))])
    page = 0x1000
    seed = 5600
    for round_number, failure in enumerate(("crc", "slverr")):
        data = gen.gen_logs(90000, seed)
        record = case.store(data, 0, 0)
        stored = record_of(case, record)
        if failure == "crc":
            for shard in (0, 2, 5):
                corrupt_shard(case, stored, shard, 300 + shard)
        else:
            case.error(stored.handles[3] + 4096, stored.handles[3] + 4160, "r", 2)
        case.migrate(0, record, len(data))
        for index in range(2):
            put = gen.gen_2to1(300000, seed + 1 + index)
            target = case.record()
            case.put(0, put, policy=1, record=target)
            case.originals[target] = put
        seed += 10

    # each MIGRATE ends first, and the queue is drained with both PUTs still running
    for round_number in range(2):
        case.doorbell(0, 3 * (round_number + 1))
        case.wait(page + 0x24, 0xFFFF, 3 * round_number + 1)
        case.reg(page + 0x14, 1 | (1 << 8) | 2)
        case.wait(page + 0x38, 0x4, 0x4)
        case.check(page + 0x24, 0xFFFF, 3 * round_number + 3)
        case.reg(page + 0x14, 1 | (1 << 8))
    return case


def drain_get():
    case = Case("drain_get", "fifteen GETs of RS(8,3) objects at 16 KiB on queues 1 to 3, then a "
                "GET on queue 0, which is drained while it waits behind them in en_get")
    case.profile(0, 8, 3)
    for queue in range(4):
        case.queue(queue)
    case.start()
    records = []
    for index, length in enumerate((90000, 101000, 112000, 120000)):
        data = gen.gen_2to1(length, 5900 + index)
        records.append((case.store(data, 0, 2), length))
    for number in range(15):
        record, length = records[number % 4]
        case.get(1 + number % 3, record, length, case.destination(length))
    record, length = records[3]
    case.get(0, record, length, case.destination(length))

    page = 0x1000
    for queue in (1, 2, 3):
        case.doorbell(queue)
    case.idle(200)
    case.doorbell(0)
    case.wait(page + 0x1C, 0xFFFF, 1)
    case.idle(20)
    case.reg(page + 0x14, 1 | (1 << 8) | 2)
    case.wait(page + 0x38, 0x4, 0x4)
    case.check(page + 0x24, 0xFFFF, 1)
    case.reg(page + 0x14, 1 | (1 << 8))
    return case


def arc_stripe_edges():
    case = arc_setup("arc_stripe_edges", "archive objects that end on a stripe boundary and one "
                     "byte past it", [(4, 2), (8, 3)], [(80, 1 << 20)],
                     [([(0, 0, 0, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER)),
                      ([(0, 1, 2, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER))])
    objects = []
    seed = 5700
    for policy, k, unit in ((0, 4, 4096), (1, 8, 16384)):
        stripe = k * unit
        for target in (3 * stripe, 3 * stripe + 1) if k == 4 else (stripe, stripe + 1):
            objects.append((search_length(target, seed, kind="logs", coded=True), policy))
            seed += 1
    records = put_then_get(case, objects)
    for (data, _), record in zip(objects, records):
        case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(5, 30000)]),
                 erase=shards_of([0]))
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    return case


def gate_arc():
    case = arc_setup("gate_arc", "an archive PUT of one object, then a GET of it with data shard 0 "
                     "named lost", [(4, 2)], [(16, 1 << 20)],
                     [([(0, 0, 0, ARCHIVE)] * 4, (0, NEVER, NEVER, NEVER))])
    data = gen.gen_logs(12000, 5800)
    records = put_then_get(case, [(data, 0)])
    destination = case.destination(len(data))
    case.get(GET_QUEUE, records[0], len(data), destination, erase=shards_of([0]))

    # ARC_BUSY shows en_hfc during the PUT and en_hfd during the GET, and is clear at the end
    case.doorbell(0)
    case.wait_any(ARC_BUSY, 0x0F)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    case.wait_any(ARC_BUSY, 0x70)
    case.wait(0x00C, 0x1F, 0)
    case.check(ARC_BUSY, 0x7F, 0)

    # the block must stay in the archive form and reach both data shards
    stored = record_of(case, records[0])
    header = case.dev.mem.read(stored.handles[0], HEADER_BYTES)
    _, coded, raw, _ = archive.header_fields(header)
    assert stored.format == ARCHIVE and coded and not raw
    assert stored.lengths()[1] > 0
    return case


def arc_perf_get():
    case = Case("arc_perf_get", "16 degraded GETs of the 1 MiB perf objects stored in the archive "
                "format, data shards 0 and 5 lost")
    case.profile(0, 8, 3)
    case.queue(GET_QUEUE, size=5)
    case.start()
    for index in range(16):
        data = gen.gen_2to1(1 << 20, 5000 + index)
        record = case.store(data, 0, 2, keep=False, fmt=ARCHIVE)
        case.get(GET_QUEUE, record, len(data), case.destination(len(data), fill=False),
                 erase=shards_of([0, 5]))
    case.doorbell(GET_QUEUE)
    return case


def arc_perf_migrate(name, text, stored, target):
    """Four 1 MiB perf objects stored in tier 0 with format stored, all of them MIGRATEd back to
    back to tier 1 with format target."""
    case = Case(name, text)
    case.profile(0, 8, 3)
    case.pool(0, 44, 147456)
    case.policy(0, [(0, 0, 2, stored)] + [(0, 0, 2, target)] * 3,
                thresholds=(0, PASSED, NEVER, NEVER))
    case.queue(GET_QUEUE, size=5)
    case.start()
    moved = []
    for index in range(4):
        data = gen.gen_2to1(1 << 20, 5000 + index)
        record = case.store(data, 0, 2, fmt=stored)
        moved.append(case.migrate(GET_QUEUE, record, len(data)))
        case.originals[moved[-1]] = data
    case.doorbell(GET_QUEUE)

    for address in moved:
        placed = record_of(case, address)
        assert placed.tier == 1 and placed.format == target
    return case


def arc_perf_migrate_in():
    return arc_perf_migrate("arc_perf_migrate_in", "4 MIGRATEs of the 1 MiB perf objects from "
                            "an LZ4 tier to an archive tier, RS(8,3) at 16 KiB", 0, ARCHIVE)


def arc_perf_migrate_out():
    return arc_perf_migrate("arc_perf_migrate_out", "4 MIGRATEs of the 1 MiB perf objects from "
                            "an archive tier to an LZ4 tier, RS(8,3) at 16 KiB", ARCHIVE, 0)


# cycles from a doorbell to the completion of the PUT beside the waiting GETs, and of the GET
# beside the waiting PUTs
PUT_BOUND = 2000
GET_BOUND = 4000


def sq_streams():
    case = Case("sq_streams", "a PUT beside GETs that wait on slow shard reads, then a GET beside "
                "PUTs that wait on slow free-ring reads")
    case.profile(0, 4, 2)
    case.pool(0, 32)
    case.pool(1, 64, enable=False)
    case.policy(0, (0, 0, 0))
    case.policy(1, (1, 0, 0))
    case.queue(0)
    case.queue(1)
    case.start()
    ring = case.dev.pools[1].ring
    case.latency(ring, ring + (8 << case.dev.pools[1].size), 12000)

    # GETs of 20 to 24 KB objects whose shard reads answer 15,000 cycles after the AR
    for index in range(6):
        data = gen.gen_2to1(20000 + 800 * index, 4500 + index)
        record = case.store(data, 0, 0)
        case.get(0, record, len(data))
    case.latency(STORE_REGION, case.next[STORE_REGION], 15000)
    put = case.put(1, mixed(1000, 4510))

    # PUTs into pool 1, whose store is empty, and a GET of a 20 KB object
    for index in range(8):
        case.put(0, mixed(500 + 200 * index, 4520 + index), policy=1)
    data = gen.gen_2to1(20000, 4530)
    get = case.get(1, case.store(data, 0, 0), len(data))

    case.doorbell(0, 6)
    case.idle(300)
    case.doorbell(1, 1)
    case.bound(1, put, PUT_BOUND)
    case.wait_cq(0)
    case.wait_cq(1)

    case.reg(0x3040 + 0x1C, 1)
    case.doorbell(0)
    case.idle(400)
    case.doorbell(1)
    case.bound(1, get, GET_BOUND)
    return case


CASES = {
    "gate_put_get": gate_put_get,
    "gate_arc": gate_arc,
    "gate_lrc": gate_lrc,
    "get_clean": get_clean,
    "get_degraded": get_degraded,
    "get_unrecoverable": get_unrecoverable,
    "get_reload": get_reload,
    "get_profile_busy": get_profile_busy,
    "get_corrupt": get_corrupt,
    "get_dma_err": get_dma_err,
    "get_reset": get_reset,
    "get_mixed": get_mixed,
    "scrub": top_scrub,
    "perf_get": perf_get,
    "perf_lrc_get": perf_lrc_get,
    "perf_lrc_reads": perf_lrc_reads,
    "migrate_degraded": migrate_degraded,
    "migrate_too_large": migrate_too_large,
    "migrate_shard_error": migrate_shard_error,
    "migrate_unrecover": migrate_unrecover,
    "migrate_corrupt": migrate_corrupt,
    "get_singular": get_singular,
    "arc_get": arc_get,
    "arc_migrate": arc_migrate,
    "arc_scrub": arc_scrub,
    "arc_dma": arc_dma,
    "arc_drain": arc_drain,
    "drain_get": drain_get,
    "arc_stripe_edges": arc_stripe_edges,
    "arc_perf_get": arc_perf_get,
    "arc_perf_migrate_in": arc_perf_migrate_in,
    "arc_perf_migrate_out": arc_perf_migrate_out,
    "sq_streams": sq_streams,
}

LARGE = {"perf_get", "perf_lrc_get"}

# cases whose phase A reads the testbench can count (expect_reads.txt)
PHASE_A_COUNTED = {"perf_lrc_get", "perf_lrc_reads", "gate_lrc"}
