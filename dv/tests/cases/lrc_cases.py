#!/usr/bin/env python3
"""SCRUB, MIGRATE, archive, reset and DMA error scenarios of locally repairable profiles."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import get_case  # noqa: E402
from enmodel import gen, lrc  # noqa: E402
from enmodel.block import compress_object  # noqa: E402
from enmodel.case import CLOCK, Case  # noqa: E402
from enmodel.stripe import UNIT_BYTES  # noqa: E402
from get_cases import (ARCHIVE, CASES, GET_QUEUE, NEVER, PASSED, corrupt_shard,  # noqa: E402
                       put_then_get, record_of, shards_of, threshold)
from put_cases import mixed  # noqa: E402
from random_cases import SECOND, THRESHOLDS, moved_ctime, settle  # noqa: E402


def lrc_profile(case, index, k=12, m=4, l=2):
    case.profile(index, k, m, lrc.lrc_matrix(k, m, l), l=l)


def stored_l(case, record):
    return case.dev.mem.read(record + 33, 1)[0]


def unit_line(case, record, shard, stripe, line=0):
    """The 64-byte line at line of a shard's unit in a stripe."""
    stored = record_of(case, record)
    address = stored.handles[shard] + stripe * stored.unit_bytes + 64 * line
    return address, address + 64


def stripes_of(case, record):
    stored = record_of(case, record)
    return (stored.lengths()[0] + stored.unit_bytes - 1) // stored.unit_bytes


# scrub
def lrc_scrub():
    case = Case("lrc_scrub", "SCRUB of LRC(12,2,2) objects with failing data, local parity and "
                "global parity units")
    lrc_profile(case, 0)
    case.pool(0, 20)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    unit = UNIT_BYTES[0]
    seed = 6000

    def stored(length, code_unit=0):
        nonlocal seed
        data = gen.gen_2to1(length, seed)
        seed += 1
        return case.store(data, 0, code_unit), len(data)

    scrubs = []

    # a data unit fails its local row and both global rows
    record, length = stored(150000)
    corrupt_shard(case, record_of(case, record), 3, unit + 77)
    scrubs.append((record, length, 4))

    # a local parity unit in a stripe whose second group holds no data, and a global parity unit
    data = gen.gen_2to1(118000, seed)
    seed += 1
    clen = len(compress_object(data))
    last = (clen - 1) // (12 * unit)
    assert clen - last * 12 * unit <= 6 * unit, "second group of the last stripe holds data"
    record = case.store(data, 0, 0)
    corrupt_shard(case, record_of(case, record), 13, last * unit + 40)
    corrupt_shard(case, record_of(case, record), 14, 200)
    scrubs.append((record, len(data), 4))

    # data and local parity of the second group in one stripe, a data unit of the first group in
    # the next, with room for one report entry
    record, length = stored(200000, 1)
    corrupt_shard(case, record_of(case, record), 10, 3000)
    corrupt_shard(case, record_of(case, record), 13, 64)
    corrupt_shard(case, record_of(case, record), 0, UNIT_BYTES[1] + 5)
    scrubs.append((record, length, 1))

    # the object of a PUT, clean
    data = mixed(60000, seed)
    put = put_then_get(case, [(data, 0)])[0]
    for record, length, capacity in scrubs:
        case.scrub(GET_QUEUE, record, length, capacity)
    case.scrub(GET_QUEUE, put, len(data), 2)
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    assert stored_l(case, put) == 2
    return case


# migrate
def lrc_migrate():
    case = Case("lrc_migrate", "MIGRATEs from RS(8,3) to LRC(12,2,2) and back, and degraded "
                "MIGRATEs out of an LRC tier, then GETs of the new records")
    case.profile(0, 8, 3)
    lrc_profile(case, 1)
    case.pool(0, 24)
    case.pool(1, 20)
    case.pool(2, 40)
    case.policy(0, [(0, 0, 2), (1, 1, 0), (0, 0, 2), (0, 0, 2)],
                thresholds=(0, NEVER, NEVER, NEVER))
    case.policy(1, [(1, 1, 0), (2, 0, 1), (2, 0, 1), (2, 0, 1)],
                thresholds=(0, PASSED, NEVER, NEVER))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()

    # round trip of a PUT: a lost RS(8,3) data shard on the way in, a local repair on the way out
    data = gen.gen_2to1(250000, 6100)
    start = put_then_get(case, [(data, 0)])[0]
    coded = case.migrate(GET_QUEUE, start, len(data), erase=shards_of([2]))
    back = case.migrate(GET_QUEUE, coded, len(data), erase=shards_of([4]))
    for target in (coded, back):
        case.originals[target] = data

    # out of the LRC tier: a named data shard, a data shard failing its CRC, and one shard lost
    # in each group beside a failing global parity shard
    moved = []
    for index, (length, erase, failing) in enumerate(((150000, [9], []), (120000, [], [1]),
                                                      (100000, [0, 6], [15]))):
        source = gen.gen_2to1(length, 6110 + index)
        record = case.store(source, 1, 0, policy=1, pool=1)
        stored = record_of(case, record)
        for shard in failing:
            corrupt_shard(case, stored, shard, 300 + 64 * shard)
        target = case.migrate(GET_QUEUE, record, length, erase=shards_of(erase))
        case.originals[target] = source
        moved.append((target, length))

    # the new records read back, and the LRC record with a local parity lost in its group
    gets = [(back, len(data), [0]), (coded, len(data), [7, 13])]
    gets += [(target, length, erase) for (target, length), erase in zip(moved, ([3], [], [0, 9]))]
    for record, length, erase in gets:
        case.get(GET_QUEUE, record, length, case.destination(length, [(5, 60000)]),
                 erase=shards_of(erase))

    # a MIGRATE is rung only once the record it reads has been written
    case.doorbell(0)
    case.wait_cq(0)
    threshold(case, 0, 1, 0)
    case.doorbell(GET_QUEUE, 1)
    case.wait_cq(GET_QUEUE)
    threshold(case, 0, 1, NEVER)
    case.doorbell(GET_QUEUE, 5)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)

    original, returned = record_of(case, start), record_of(case, back)
    assert returned.profile == 0 and returned.clen == original.clen
    assert returned.crcs == original.crcs
    for old, new, length in zip(original.handles, returned.handles, original.lengths()):
        assert case.dev.mem.read(old, length) == case.dev.mem.read(new, length)
    assert record_of(case, coded).profile == 1 and stored_l(case, coded) == 2
    assert stored_l(case, back) == 0
    for target, _ in moved:
        assert record_of(case, target).profile == 0 and stored_l(case, target) == 0
    return case


# archive tier
def lrc_arc():
    case = Case("lrc_arc", "PUTs into an LRC(12,2,2) archive tier, read back with local, global "
                "and parity erasures")
    lrc_profile(case, 0)
    case.pool(0, 80)
    case.policy(0, [(0, 0, 0, ARCHIVE)] * 4, thresholds=(0, NEVER, NEVER, NEVER))
    case.policy(1, [(0, 0, 1, ARCHIVE)] * 4, thresholds=(0, NEVER, NEVER, NEVER))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    objects = [(gen.gen_logs(150000, 6200), 0), (gen.gen_json(200001, 6201), 0),
               (gen.gen_2to1(120000, 6202), 1), (gen.gen_logs(700, 6203), 0)]
    records = put_then_get(case, objects)

    # one lost data shard, one in each group, two in one group, a data shard with its local
    # parity, and the only data unit of a one-unit object
    plans = [(0, [2]), (0, [0, 7]), (1, [0, 1]), (2, [5, 12]), (3, [0]), (1, [])]
    data = gen.gen_logs(130000, 6204)
    stored = case.store(data, 0, 0, fmt=ARCHIVE)
    for index, erase in plans:
        source = objects[index][0]
        case.get(GET_QUEUE, records[index], len(source),
                 case.destination(len(source), [(7, 40000)]), erase=shards_of(erase))
    case.get(GET_QUEUE, stored, len(data), case.destination(len(data)), erase=shards_of([10]))
    case.doorbell(0)
    case.wait_cq(0)

    # a data shard of the second object fails its CRC once the PUTs are out
    case.corrupted = {records[1]}
    corrupt_shard(case, record_of(case, records[1]), 8, 100, after_image=True)
    case.doorbell(GET_QUEUE)
    for record in records:
        assert record_of(case, record).format == ARCHIVE and stored_l(case, record) == 2
    return case


# reset
def lrc_reset():
    case = Case("lrc_reset", "reset with LRC(12,2,2) GETs, a MIGRATE out of the LRC tier and PUTs "
                "into it in flight")
    lrc_profile(case, 0)
    case.profile(1, 8, 3)
    case.pool(0, 64)
    case.pool(1, 32)
    case.policy(0, [(0, 0, 0), (0, 0, 0), (1, 1, 2), (1, 1, 2)], thresholds=THRESHOLDS)
    for queue in range(4):
        case.queue(queue)
    case.start()

    # the first completion is that of a PUT, with the local repair GET then in its rebuild
    local = case.store(gen.gen_2to1(400000, 6300), 0, 0)
    wide = case.store(gen.gen_2to1(400000, 6301), 0, 0)
    corrupt_shard(case, record_of(case, wide), 13, 500)
    moving = case.store(gen.gen_2to1(400000, 6302), 0, 0, ctime=moved_ctime())
    data = gen.gen_2to1(300000, 6304)
    second = case.record()
    case.put(0, data, record=second, ctime=CLOCK - SECOND)
    case.originals[second] = data
    short = mixed(3000, 6303)
    first = case.record()
    case.put(0, short, record=first, ctime=CLOCK - SECOND)
    case.originals[first] = short
    case.get(1, local, 400000, case.destination(400000, [(9, 65536)]), erase=shards_of([3]))
    case.get(2, wide, 400000, case.destination(400000, [(1, 100000)]), erase=shards_of([0, 1]))
    target = case.migrate(3, moving, 400000, erase=shards_of([8]))
    case.originals[target] = case.originals[moving]

    # the PUTs and the MIGRATE read back once everything before them completed
    case.get(1, second, len(data), case.destination(len(data), [(5, 100000)]),
             erase=shards_of([2, 7]))
    case.get(2, first, len(short), erase=shards_of([0]))
    case.get(3, target, 400000, erase=shards_of([1]))
    for queue in (1, 2, 3):
        case.doorbell(queue, 1)
    case.wait(0x00C, 0x1F, 3)
    case.doorbell(0, 2)
    settle(case, range(4))
    for queue in (1, 2, 3):
        case.doorbell(queue)
    case.busy_at_reset = [0, 1, 2, 3]
    return case


# errors on the memory port
def lrc_dma():
    case = Case("lrc_dma", "SLVERR and DECERR on the survivor reads of LRC(12,2,2) repairs, with "
                "the GETs beside them unaffected")
    lrc_profile(case, 0)
    case.profile(1, 8, 3)
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    objects = []
    for index in range(8):
        data = gen.gen_2to1(100000 + 5000 * index, 6400 + index)
        objects.append((case.store(data, 0, 0), len(data)))
    other = gen.gen_2to1(90000, 6410)
    plain = case.store(other, 1, 1)

    # a survivor of a local repair in stripe 0, read by the early phase A and the verify pass,
    # then a local repair of the other group behind it
    low, high = unit_line(case, objects[0][0], 4, 0, 3)
    case.error(low, high, "r", 2)
    first = [(0, [2]), (1, [9])]

    # the named shard itself, a shard outside the survivor set, a global parity shard of a
    # global repair, and a local parity shard under a SCRUB
    low, high = unit_line(case, objects[2][0], 2, 0, 1)
    case.error(low, high, "r", 2)
    low, high = unit_line(case, objects[3][0], 1, 1)
    case.error(low, high, "r", 3)
    low, high = unit_line(case, objects[4][0], 15, 0, 2)
    case.error(low, high, "r", 2)
    low, high = unit_line(case, objects[5][0], 13, stripes_of(case, objects[5][0]) - 1)
    case.error(low, high, "r", 2)
    second = [(2, [2]), (3, [8]), (4, [0, 1]), (6, [5])]

    # a DECERR on a survivor of the early phase A with the repair of the next GET waiting
    low, high = unit_line(case, objects[7][0], 11, 0)
    case.error(low, high, "r", 3)
    third = [(7, [6]), (6, [11])]

    for number, erase in first:
        record, length = objects[number]
        case.get(GET_QUEUE, record, length, erase=shards_of(erase))
    for number, erase in second:
        record, length = objects[number]
        case.get(GET_QUEUE, record, length, erase=shards_of(erase))
    case.scrub(GET_QUEUE, objects[5][0], objects[5][1], 2)
    case.get(GET_QUEUE, plain, len(other), erase=shards_of([3]))
    for number, erase in third:
        record, length = objects[number]
        case.get(GET_QUEUE, record, length, erase=shards_of(erase))
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE, 8)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)
    return case


CASES.update({
    "lrc_scrub": lrc_scrub,
    "lrc_migrate": lrc_migrate,
    "lrc_arc": lrc_arc,
    "lrc_reset": lrc_reset,
    "lrc_dma": lrc_dma,
})

if __name__ == "__main__":
    sys.exit(get_case.main())
