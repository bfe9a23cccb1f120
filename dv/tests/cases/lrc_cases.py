"""Locally repairable profiles for the top-level testbench, built on the device model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from enmodel import gen, lrc  # noqa: E402
from enmodel.case import Case  # noqa: E402
from enmodel.readpath import survivors  # noqa: E402
from enmodel.stripe import gf_inv  # noqa: E402
from enmodel.tier import STATUS_NAMES  # noqa: E402
from get_cases import GET_QUEUE, NEVER, PASSED, corrupt_shard, put_then_get, record_of, \
    shards_of, threshold  # noqa: E402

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


CASES = {
    "lrc_get": lrc_get,
    "lrc_rewrite": lrc_rewrite,
    "lrc_singular": lrc_singular,
    "lrc_profile_busy": lrc_profile_busy,
}
