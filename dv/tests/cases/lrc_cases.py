"""Locally repairable profiles for the top-level testbench, built on the device model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from enmodel import gen, lrc  # noqa: E402
from enmodel.block import compress_object  # noqa: E402
from enmodel.case import CLOCK, Case  # noqa: E402
from enmodel.readpath import survivors  # noqa: E402
from enmodel.stripe import UNIT_BYTES, gf_inv  # noqa: E402
from enmodel.tier import STATUS_NAMES  # noqa: E402
from get_cases import ARCHIVE, GET_QUEUE, NEVER, PASSED, corrupt_shard, put_then_get, \
    record_of, shards_of, threshold  # noqa: E402
from put_cases import mixed  # noqa: E402
from random_cases import SECOND, THRESHOLDS, moved_ctime, settle  # noqa: E402

LRC_CFG = 0x0002040C
PROFILE_PAGE = 0x4000


def cfg_address(profile):
    return PROFILE_PAGE + 0x100 * profile


def coef_address(profile, row, word):
    return PROFILE_PAGE + 0x100 * profile + 0x40 + 16 * row + 4 * word


def coef_word(coef, row, word):
    values = list(coef[row][4 * word:4 * word + 4])
    return int.from_bytes(bytes(values + [0] * (4 - len(values))), "little")


def expect(case, jobs):
    """Completions in order against (status, result) pairs; None leaves the result unchecked."""
    done = case.dev.completions
    assert len(done) == len(jobs), (len(done), len(jobs))
    for index, (got, (status, result)) in enumerate(zip(done, jobs)):
        assert STATUS_NAMES[got.status] == status, (index, STATUS_NAMES[got.status], status)
        if result is not None:
            assert got.result == result, (index, hex(got.result or 0), hex(result))


def release_one(erase, k, m):
    """Result of a GET under a Cauchy profile: E and the k lowest-index shards outside it."""
    if not erase & ((1 << k) - 1):
        return erase
    return erase | sum(1 << i for i in survivors(erase, k, m)) << 32


def lrc_result(erase):
    plan = lrc.outcome(lrc.lrc_matrix(12, 4, 2), 12, 4, 2, erase)
    return erase | plan["survivors"] << 32


def lrc_setup(name, text, pools, policies):
    """LRC(12,2,2) as profile 0 and RS(8,3) as profile 1, pools of (buffers, bufsize), policies of
    (tiers, thresholds), queues 0 and 1."""
    case = Case(name, text)
    case.profile(0, 12, 4, l=2)
    case.profile(1, 8, 3)
    for index, (buffers, bufsize) in enumerate(pools):
        case.pool(index, buffers, bufsize)
    for index, (tiers, thresholds) in enumerate(policies):
        case.policy(index, tiers, thresholds=thresholds)
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    return case


def lrc_get():
    case = lrc_setup("lrc_get", "LRC(12,2,2) GETs with lost data and parity shards beside RS(8,3)",
                     [(60, 1 << 20)],
                     [((0, 0, 0), (0, NEVER, NEVER, NEVER)),
                      ((0, 1, 0), (0, NEVER, NEVER, NEVER))])
    lrc_data = gen.gen_2to1(110000, 5000)
    short = gen.gen_2to1(20000, 5001)
    rs_data = gen.gen_2to1(90000, 5002)
    first, second, third = put_then_get(case, [(lrc_data, 0), (short, 0), (rs_data, 1)])

    # named erasures
    patterns = [([0, 1], "OK"), ([0, 6], "OK"), ([3, 12], "OK"), ([7, 13, 15], "OK"),
                ([0, 1, 6], "OK"), ([4, 9, 12], "OK"), ([5, 10, 14], "OK"),
                ([0, 1, 12, 13], "OK"), ([0, 6, 14, 15], "OK"), ([2, 3, 7, 13], "OK"),
                ([6, 8, 14], "OK"), ([0, 1, 14, 15], "UNRECOVERABLE"),
                ([6, 7, 8, 14], "UNRECOVERABLE"), ([0, 1, 2, 3, 4], "UNRECOVERABLE")]
    lrc_gets = [0] + [1 << j for j in range(12)] + [shards_of(erase) for erase, _ in patterns]
    statuses = ["OK"] * 13 + [status for _, status in patterns]
    short_gets = [shards_of([1]), shards_of([8]), shards_of([0, 7])]
    statuses += ["OK"] * 3
    rs_gets = [0] + [shards_of(erase) for erase in ([2], [0, 9], [1, 5, 10], [0, 1, 2, 3])]
    gets = [(first, lrc_data, erase) for erase in lrc_gets]
    gets += [(second, short, erase) for erase in short_gets]
    gets += [(third, rs_data, erase) for erase in rs_gets]
    named = len(gets)

    # each data shard failing its CRC in turn, and one shard of the RS(8,3) object
    gets += [(first, lrc_data, 0)] * 12 + [(third, rs_data, shards_of([6]))]
    for record, data, erase in gets:
        case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(3, 30001)]),
                 erase=erase)
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE, named)
    case.wait_cq(GET_QUEUE)
    stored = record_of(case, first)
    lengths = stored.lengths()
    for j in range(12):
        offset = 4096 + 64 * j + 5 if lengths[j] > 4096 else 64 * j + 5
        corrupt_shard(case, stored, j, offset, after_image=True)
        case.doorbell(GET_QUEUE, named + j + 1)
        case.wait_cq(GET_QUEUE)
        corrupt_shard(case, stored, j, offset, after_image=True)
    rs_stored = record_of(case, third)
    corrupt_shard(case, rs_stored, 4, 77, after_image=True)
    case.doorbell(GET_QUEUE)
    case.wait_cq(GET_QUEUE)
    corrupt_shard(case, rs_stored, 4, 77, after_image=True)

    jobs = [("OK", None)] * 3
    for erase, status in zip(lrc_gets + short_gets, statuses):
        jobs.append((status, erase if status == "UNRECOVERABLE" else lrc_result(erase)))
    for j in range(12):
        assert bin(lrc_result(1 << j) >> 32).count("1") == 6
    for erase in rs_gets:
        if bin(erase).count("1") > 3:
            jobs.append(("UNRECOVERABLE", erase))
        else:
            jobs.append(("OK", release_one(erase, 8, 3)))
    jobs += [("OK", lrc_result(1 << j)) for j in range(12)]
    jobs.append(("OK", release_one(shards_of([4, 6]), 8, 3)))
    case.run()
    expect(case, jobs)
    return case


def lrc_rewrite():
    case = Case("lrc_rewrite", "profile 2 rewritten from RS(16,4) to LRC(12,2,2), columns 12 to "
                "15 kept, then l changed under its object")
    case.profile(2, 16, 4)
    case.profile(3, 8, 2)
    case.reg(cfg_address(3), 0x00030208)
    case.pool(0, 60)
    case.pool(1, 60)
    case.policy(0, [(0, 2, 0), (1, 2, 0), (1, 2, 0), (1, 2, 0)],
                thresholds=(0, NEVER, NEVER, NEVER))
    case.policy(1, (0, 3, 0))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    before = gen.gen_2to1(140000, 5100)
    after = gen.gen_2to1(110000, 5101)
    old, new = put_then_get(case, [(before, 0), (after, 0)])

    # l above m makes profile 3 invalid
    case.put(0, gen.gen_2to1(30000, 5102), policy=1)
    case.get(GET_QUEUE, old, len(before), erase=shards_of([3]))
    case.get(GET_QUEUE, new, len(after), case.destination(len(after), [(5, 20000)]),
             erase=shards_of([3]))
    case.get(GET_QUEUE, new, len(after))
    case.get(GET_QUEUE, new, len(after), erase=shards_of([3]))
    case.migrate(GET_QUEUE, new, len(after), erase=shards_of([3]))
    case.scrub(GET_QUEUE, new, len(after), 4)
    case.get(GET_QUEUE, old, len(before))

    # RS(16,4) in use first
    case.doorbell(0, 1)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE, 1)
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)

    # CFG and coefficient words 0 to 2 of every row rewritten, word 3 left as it was
    rs = [[gf_inv((16 + r) ^ j) for j in range(16)] for r in range(4)]
    local = lrc.lrc_matrix(12, 4, 2)
    case.reg(cfg_address(2), LRC_CFG)
    for row in range(4):
        for word in range(3):
            case.reg(coef_address(2, row, word), coef_word(local, row, word))
    case.check(cfg_address(2), 0xFFFFFFFF, LRC_CFG)
    for row in range(4):
        for word in range(4):
            table = local if word < 3 else rs
            case.check(coef_address(2, row, word), 0xFFFFFFFF, coef_word(table, row, word))

    case.check(cfg_address(3), 0xFFFFFFFF, 0x00030208)
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE, 3)
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)

    # l = 1 no longer matches the record, and tier 1 is now due
    case.reg(cfg_address(2), 0x0001040C)
    case.check(cfg_address(2), 0xFFFFFFFF, 0x0001040C)
    threshold(case, 0, 1, PASSED)
    case.doorbell(GET_QUEUE)

    case.run()
    assert case.dev.mem.read(new, 64)[33] == 2
    expect(case, [("OK", None), ("OK", release_one(shards_of([3]), 16, 4)), ("OK", None),
                  ("INVALID", None), ("OK", shards_of([3]) | 0x1037 << 32), ("OK", 0)]
           + [("INVALID", None)] * 4)
    return case


def lrc_singular():
    case = lrc_setup("lrc_singular", "LRC(12,2,2) GET and MIGRATE of the singular pattern "
                     "{0, 1, 6, 7}, then a MIGRATE into the buffers it returned",
                     [(40, 1 << 20), (11, 1 << 20)],
                     [([(0, 0, 0), (1, 1, 0), (1, 1, 0), (1, 1, 0)],
                       (0, PASSED, NEVER, NEVER))])
    data = gen.gen_2to1(110000, 5200)
    record = case.store(data, 0, 0)
    case.originals[record] = data
    singular = shards_of([0, 1, 6, 7])
    case.get(GET_QUEUE, record, len(data), case.destination(len(data), [(3, 40000)]),
             erase=singular)
    case.migrate(GET_QUEUE, record, len(data), erase=singular)
    case.get(GET_QUEUE, record, len(data), erase=shards_of([2, 8, 11, 12]))
    case.get(GET_QUEUE, record, len(data), erase=shards_of([0, 1, 6]))
    case.migrate(GET_QUEUE, record, len(data), erase=singular)

    # the pool holds exactly one placement, so this MIGRATE needs the buffers given back
    target = case.migrate(GET_QUEUE, record, len(data), erase=shards_of([0, 6]))
    case.originals[target] = data
    case.get(GET_QUEUE, target, len(data), erase=shards_of([1]))
    case.get(GET_QUEUE, record, len(data))

    # a job behind a MIGRATE can be admitted before that MIGRATE gives its buffers back, and the
    # new record must be written before its GET is rung
    case.doorbell(GET_QUEUE, 5)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE, 6)
    case.wait_cq(GET_QUEUE)
    case.doorbell(GET_QUEUE)

    case.run()
    expect(case, [("SINGULAR", lrc_result(singular)), ("SINGULAR", None),
                  ("SINGULAR", lrc_result(shards_of([2, 8, 11, 12]))),
                  ("OK", lrc_result(shards_of([0, 1, 6]))), ("SINGULAR", None),
                  ("OK", 8 | 3 << 8 | shards_of([0, 6]) << 32),
                  ("OK", release_one(shards_of([1]), 8, 3)), ("OK", 0)])
    assert case.dev.mem.read(target, 64)[33] == 0
    return case


def lrc_profile_busy():
    case = lrc_setup("lrc_profile_busy", "CFG and COEF writes to an LRC(12,2,2) profile refused "
                     "while a degraded GET of it runs", [], [])
    data = gen.gen_2to1(110000, 5300)
    record = case.store(data, 0, 0)
    case.originals[record] = data
    for erase in ([3], [0, 6], [3], [3]):
        case.get(GET_QUEUE, record, len(data), erase=shards_of(erase))

    # from the fetch, and again once the record has been read
    case.doorbell(GET_QUEUE, 1)
    case.wait(0x00C, 0x1F, 1)
    case.refused(cfg_address(0), 0x0001040C)
    case.refused(coef_address(0, 0, 0), 0x01010100)
    case.wait_reads(4)
    case.refused(cfg_address(0), 0x0003040C)
    case.refused(coef_address(0, 2, 2), 0)
    case.check(cfg_address(0), 0xFFFFFFFF, LRC_CFG)
    case.check(coef_address(0, 0, 0), 0xFFFFFFFF, 0x01010101)
    case.check(coef_address(0, 2, 2), 0xFFFFFFFF, 0xBA7AA747)
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)

    # a second degraded GET, then l changed while idle and back
    case.doorbell(GET_QUEUE, 2)
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)
    case.reg(cfg_address(0), 0x0001040C)
    case.check(cfg_address(0), 0xFFFFFFFF, 0x0001040C)
    case.doorbell(GET_QUEUE, 3)
    case.wait_cq(GET_QUEUE)
    case.wait(0x00C, 0x1F, 0)
    case.reg(cfg_address(0), LRC_CFG)
    case.doorbell(GET_QUEUE)

    case.run()
    expect(case, [("OK", lrc_result(shards_of([3]))), ("OK", lrc_result(shards_of([0, 6]))),
                  ("INVALID", None), ("OK", lrc_result(shards_of([3])))])
    return case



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
    case.profile(0, 12, 4, l=2)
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
    case.profile(1, 12, 4, l=2)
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
    case.profile(0, 12, 4, l=2)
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
    case.profile(0, 12, 4, l=2)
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
    case.profile(0, 12, 4, l=2)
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


def lrc_overlap():
    """Local rows over shards 0 to 4 and 3 to 7, so a lost shard 3 or 4 lies in both."""
    case = Case("lrc_overlap", "LRC(8,1,2) whose local rows overlap: the lower row repairs a shard "
                "that both hold alone")
    local = [[int(j <= 4) for j in range(8)], [int(j >= 3) for j in range(8)]]
    coef = local + [[gf_inv(8 ^ j) for j in range(8)]]
    case.profile(0, 8, 3, coef=coef, l=2)
    case.pool(0, 40)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.queue(GET_QUEUE)
    case.start()
    data = gen.gen_2to1(70000, 5300)
    (record,) = put_then_get(case, [(data, 0)])
    patterns = [[3], [4], [3, 4], [0, 7], [3, 10], [2, 6, 8]]
    for erase in patterns:
        case.get(GET_QUEUE, record, len(data), erase=shards_of(erase))
    case.doorbell(0)
    case.wait_cq(0)
    case.doorbell(GET_QUEUE)
    case.run()

    support = lrc.supports(coef, 8)
    jobs = [("OK", None)]
    for erase in patterns:
        plan = lrc.outcome(coef, 8, 3, 2, shards_of(erase))
        jobs.append((plan["outcome"], shards_of(erase) | plan["survivors"] << 32))
    assert lrc.plan(8, 3, 2, support, shards_of([3]))["repairs"] == [(0, 3)]
    assert lrc.plan(8, 3, 2, support, shards_of([4]))["repairs"] == [(0, 4)]
    expect(case, jobs)
    return case


CASES = {
    "lrc_get": lrc_get,
    "lrc_rewrite": lrc_rewrite,
    "lrc_singular": lrc_singular,
    "lrc_profile_busy": lrc_profile_busy,
    "lrc_scrub": lrc_scrub,
    "lrc_migrate": lrc_migrate,
    "lrc_arc": lrc_arc,
    "lrc_reset": lrc_reset,
    "lrc_dma": lrc_dma,
    "lrc_overlap": lrc_overlap,
}
