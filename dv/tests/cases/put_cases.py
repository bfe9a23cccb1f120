"""PUT scenarios for the top-level testbench, built on the device model."""

import os
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from enmodel import archive, gen  # noqa: E402
from enmodel.block import compress_object, encode_block, split_blocks  # noqa: E402
from enmodel.case import CLOCK, DATA_REGION, Case  # noqa: E402
from enmodel.device import SQE_BYTES, Command  # noqa: E402
from enmodel.lzc import compress  # noqa: E402
from enmodel.stripe import UNIT_BYTES, replication, shard_lengths  # noqa: E402
from enmodel.tier import ST_DMA_ERROR, ST_OK  # noqa: E402

SECOND = 1_000_000_000
KINDS = {
    "2to1": gen.gen_2to1,
    "logs": gen.gen_logs,
    "json": gen.gen_json,
    "sorted": gen.gen_sorted_column,
    "column": gen.gen_random_column,
    "random": gen.gen_random,
    "zeros": gen.gen_zeros,
}
MIX = ["2to1", "logs", "random", "json", "sorted", "zeros", "column"]


def data(kind, length, seed):
    return KINDS[kind](length, seed)


def mixed(length, seed):
    return data(MIX[seed % len(MIX)], length, seed)


def basic(case, k, m, unit, buffers=80, bufsize=1 << 20, size=6):
    case.profile(0, k, m)
    case.pool(0, buffers, bufsize)
    case.policy(0, (0, 0, unit))
    case.queue(0, size=size)
    case.start()


def clen_of(source):
    return len(compress_object(source))


def search_length(target, seed, kind="2to1", steps=200, coded=False):
    """Generated data whose compressed object is exactly target bytes, found with the model.
    With coded, the object is that of an archive tier."""

    def stored(block):
        lz4_form = encode_block(block, compress)
        return archive.encode_block(lz4_form[:8], lz4_form[8:]) if coded else lz4_form

    for attempt in range(8):
        longest = 2 * target + 4 * 65536
        source = data(kind, longest, seed + 1000 * attempt)
        prefix = {}

        def clen(length):
            blocks = split_blocks(source[:length])
            full = len(blocks) - 1
            if full not in prefix:
                prefix[full] = sum(len(stored(b)) for b in blocks[:full])
            return prefix[full] + len(stored(blocks[-1]))

        length = max(1, target)
        seen = set()
        for _ in range(steps):
            got = clen(length)
            if got == target:
                return source[:length]
            seen.add(length)
            if got < target:
                step = max(1, (target - got) * 3 // 2)
            else:
                step = -max(1, (got - target) * 2)
            length = max(1, min(longest, length + step))
            while length in seen:
                length += 1
    raise ValueError(f"no length of seed {seed} compresses to {target}")


# cases
def code_case(k, m, unit):
    def build():
        case = Case(f"rs{k}{m}_u{UNIT_BYTES[unit] // 1024}k",
                    f"RS({k},{m}) at {UNIT_BYTES[unit] // 1024} KiB units, mixed objects")
        basic(case, k, m, unit)
        for index, length in enumerate([1, 100, 4097, 65536, 70001, 200000]):
            case.put(0, mixed(length, 100 * k + 10 * unit + index))
        case.doorbell(0)
        return case
    return build


def sizes():
    case = Case("sizes", "objects from 1 byte to 3 MiB, RS(8,3) at 16 KiB")
    basic(case, 8, 3, 2, buffers=200)
    lengths = [1, 2, 7, 63, 64, 65, 4095, 4096, 65535, 65536, 65537, 131072, 1 << 20,
               (3 << 20) + 17]
    for index, length in enumerate(lengths):
        case.put(0, mixed(length, 300 + index))
    case.doorbell(0)
    return case


def sgl():
    case = Case("sgl", "lists with unaligned, short and surplus segments")
    basic(case, 4, 2, 0)
    layouts = [
        [(1, 1), (3, 3), (0, 17), (5, 64), (7, 4095), (0, 1), (61, 8191), (13, 100000)],
        [(5, 1)],
        [(0, 63), (1, 65), (2, 4033), (3, 4159)],
        [(4095, 2), (4094, 3), (1, 4096)],
    ]
    lengths = [30000, 37, 50000, 20000]
    for index, (layout, length) in enumerate(zip(layouts, lengths)):
        case.put(0, mixed(length, 400 + index), segments=layout, spare=index % 2 * 3)
    case.put(0, mixed(9000, 410), segments=[(0, 3000), (17, 10000)])
    case.doorbell(0)
    return case


def wrr():
    case = Case("wrr", "four queues under weighted round robin, one pool each")
    case.profile(0, 4, 2)
    weights = [1, 2, 3, 0]
    for queue, weight in enumerate(weights):
        case.pool(queue, 48)
        case.policy(queue, (queue, 0, 1))
        case.queue(queue, size=4, weight=weight)
    for queue in range(4):
        for index in range(6):
            case.put(queue, mixed(3000 + 5000 * index + queue, 500 + 10 * queue + index),
                     policy=queue)
    for queue in range(4):
        case.doorbell(queue)
    case.start()
    return case


def back_to_back():
    case = Case("back_to_back", "twelve objects behind one doorbell, RS(4,2) at 8 KiB")
    basic(case, 4, 2, 1, buffers=100, size=5)
    for index in range(12):
        case.put(0, mixed(20000 + 7919 * index, 600 + index))
    case.doorbell(0)
    return case


def stripe_edges():
    case = Case("stripe_edges", "compressed lengths on, one byte past and 64 k + 1 past a stripe")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    case.pool(0, 80)
    case.pool(1, 80)
    case.policy(0, (0, 0, 0))
    case.policy(1, (1, 1, 2))
    case.queue(0)
    case.start()
    seed = 700
    for policy, k, unit in ((0, 4, 4096), (1, 8, 16384)):
        stripe = k * unit
        for target in (2 * stripe, 2 * stripe + 1, 2 * stripe + 64 * k + 1, 2 * stripe + 65,
                       stripe - 1, 3 * stripe + unit):
            case.put(0, search_length(target, seed), policy=policy)
            seed += 1
    case.doorbell(0)
    return case


def replication_case():
    case = Case("replication", "small objects under the replication profile")
    case.profile(0, 4, 2)
    case.profile(1, 1, 2, replication(2))
    case.profile(2, 1, 0)
    case.pool(0, 64)
    case.policy(0, (0, 0, 0), small=4096, repl=1)
    case.policy(1, (0, 0, 1), small=70000, repl=2)
    case.queue(0)
    case.start()
    for index, length in enumerate([1, 100, 4095, 4096, 10000]):
        case.put(0, mixed(length, 800 + index))
    for index, length in enumerate([5000, 69999, 70000]):
        case.put(0, mixed(length, 810 + index), policy=1)
    case.doorbell(0)
    return case


def too_large():
    case = Case("too_large", "worst-case size against k buffers, each side of the limit")
    case.profile(0, 4, 2)
    case.profile(1, 8, 2)
    case.pool(0, 32, bufsize=8192)
    case.pool(1, 32, bufsize=12288)
    case.pool(2, 40, bufsize=20480)
    case.policy(0, (0, 0, 0))
    case.policy(1, (1, 0, 1))
    case.policy(2, (2, 1, 0))
    case.queue(0)
    case.start()
    for policy, limit, blocks in ((0, 32768, 1), (1, 36864, 1), (2, 163840, 3)):
        fit = limit - 8 * blocks
        case.put(0, data("random", fit, 900 + policy), policy=policy)
        case.put(0, data("random", fit + 1, 910 + policy), policy=policy)
        case.put(0, data("2to1", fit + 1, 920 + policy), policy=policy)
    case.doorbell(0)
    return case


def no_buffer():
    case = Case("no_buffer", "empty free ring, one buffer short, exact fit, disabled pool")
    case.profile(0, 4, 2)
    case.pool(0, 64)
    case.pool(1, 0)
    case.pool(2, 5)
    case.pool(3, 6)
    case.pool(4, 16, enable=False)
    for pool in range(5):
        case.policy(pool, (pool, 0, 0))
    case.queue(0)
    case.start()
    for policy in (1, 2, 3, 3, 4, 0):
        case.put(0, mixed(5000, 1000 + policy), policy=policy)
    case.doorbell(0)
    return case


def one_pool():
    case = Case("one_pool", "six PUTs to one pool, the last ones past the store depth")
    case.profile(0, 8, 3)
    case.pool(0, 70, bufsize=1 << 18)
    case.policy(0, (0, 0, 1))
    case.queue(0)
    case.start()
    for index in range(6):
        case.put(0, mixed(40000 + 3000 * index, 1100 + index))
    case.doorbell(0)
    return case


def dr2():
    case = Case("dr2", "single-block objects back to back, RS(8,3) at 16 KiB")
    basic(case, 8, 3, 2, buffers=300, bufsize=1 << 16, size=5)
    for index in range(24):
        length = 65536 if index % 3 == 0 else 65536 - 997 * index
        case.put(0, data("2to1", length, 1200 + index))
    case.doorbell(0)
    return case


def invalid():
    case = Case("invalid", "malformed commands complete INVALID")
    case.profile(0, 4, 2)
    case.pool(0, 32)
    case.policy(0, (0, 0, 0))
    case.policy(2, (0, 0, 3))
    case.policy(3, (0, 7, 0))
    case.policy(4, (0, 0, 0), small=100000, repl=0)
    case.queue(0)
    case.start()
    source = mixed(3000, 1300)
    case.put(0, source, opcode=0)
    case.put(0, source, opcode=5)
    case.put(0, source, opcode=2)
    case.put(0, source, sglcnt=70000)
    case.put(0, source, policy=4)
    case.put(0, source, length=0)
    case.put(0, source, length=1 << 32)
    case.put(0, source, sglcnt=0)
    case.put(0, source, policy=1)
    case.put(0, source, policy=2)
    case.put(0, source, policy=3)
    case.put(0, source, record=case.record() + 32)
    case.put(0, source)
    case.doorbell(0)
    return case


def ring_wrap():
    case = Case("ring_wrap", "four-entry rings reused over ten commands, phase flips")
    basic(case, 4, 2, 0, size=2)
    for index in range(4):
        case.put(0, mixed(2000 + 1000 * index, 1400 + index))
    case.doorbell(0, 3)
    case.wait_cq(0)
    case.cq_consume(0)
    for upto in (4, 7, 8, 10):
        case.doorbell(0, upto)
        case.wait_cq(0)
        case.cq_consume(0)
    case.count[0] = 10
    return case


def tiers():
    case = Case("tiers", "age selects the tier, pool, profile and unit")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    case.profile(2, 16, 4)
    case.profile(3, 6, 0)
    case.profile(4, 3, 1)
    for pool in range(4):
        case.pool(pool, 64)
    case.policy(0, [(0, 0, 0), (1, 1, 1), (2, 2, 2), (3, 3, 0)],
                thresholds=(0, SECOND, 10 * SECOND, 100 * SECOND))
    case.policy(1, [(3, 4, 2), (2, 0, 1), (1, 1, 0), (0, 2, 2)],
                thresholds=(5 * SECOND, 6 * SECOND, 7 * SECOND, 300 * SECOND))
    case.queue(0)
    case.start()
    ages = [SECOND // 2, 5 * SECOND, 50 * SECOND, 500 * SECOND, -SECOND, 0, 5_500_000_000,
            6_500_000_000, 7_500_000_000, 400 * SECOND]
    for index, age in enumerate(ages):
        case.put(0, mixed(30000 + 11111 * index, 1500 + index), policy=index // 5 * 1,
                 ctime=CLOCK - age)
    case.doorbell(0)
    return case


def error_case(name, text, inject):
    def build():
        case = Case(name, text)
        case.profile(0, 4, 2)
        case.pool(0, 32)
        case.pool(1, 32)
        case.policy(0, (0, 0, 0))
        case.policy(1, (1, 0, 0))
        case.queue(0)
        case.queue(1)
        case.start()
        inject(case)
        return case
    return build


def err_source(resp):
    def inject(case):
        source = mixed(100000, 1600 + resp)
        case.put(0, source, policy=1, segments=[(0, 40000), (64, 60000)])
        case.put(0, mixed(30000, 1610 + resp))
        entry = case.dev.mem.read_u64(case.dev.mem.read_u64(case.dev.queues[0].sq + 24) + 16)
        case.error(entry + 4096, entry + 4160, "r", resp)
        case.doorbell(0)
    return inject


def err_list(case):
    case.put(0, mixed(50000, 1700), policy=1, segments=[(0, 5000)])
    case.put(0, mixed(30000, 1701))
    sgl = case.dev.mem.read_u64(case.dev.queues[0].sq + 24)
    case.error(sgl + 64, sgl + 128, "r", 2)
    case.doorbell(0)


def err_short(case):
    case.put(0, mixed(5000, 1750), policy=1, segments=[(0, 1000)], sglcnt=3)
    case.put(0, mixed(30000, 1751))
    case.doorbell(0)


def err_shard(case):
    case.put(0, mixed(60000, 1800), policy=1)
    case.put(0, mixed(30000, 1801))
    second = case.dev.mem.read_u64(case.dev.pools[1].ring + 8)
    case.error(second + 4096, second + 4160, "w", 2)
    case.doorbell(0)


def err_record(case):
    case.put(0, mixed(60000, 1900), policy=1)
    case.put(0, mixed(30000, 1901))
    record = case.dev.mem.read_u64(case.dev.queues[0].sq + 40)
    case.error(record + 256, record + 320, "w", 3)
    case.doorbell(0)


def err_cq(case):
    case.put(1, mixed(20000, 2000), policy=1)
    case.put(1, mixed(20000, 2001), policy=1)
    case.put(0, mixed(30000, 2002))
    cq = case.dev.queues[1].cq
    case.error(cq, cq + 32, "w", 2)
    case.doorbell(1, 1)
    case.run()
    case.wait(0x1000 + 0x40 + 0x38, 1, 1)
    case.wait(0x00C, 0x1F, 0)
    case.doorbell(1, 2)
    case.doorbell(0)


def err_sq(case):
    case.put(1, mixed(20000, 2100), policy=1)
    case.put(1, mixed(20000, 2101), policy=1)
    case.put(1, mixed(20000, 2102), policy=1)
    case.put(0, mixed(30000, 2103))
    sq = case.dev.queues[1].sq
    case.error(sq + 64, sq + 128, "r", 3)
    case.doorbell(1, 1)
    case.wait_cq(1)
    case.doorbell(1, 2)
    case.run()
    case.wait(0x1000 + 0x40 + 0x38, 1, 1)
    case.wait(0x00C, 0x1F, 0)
    case.doorbell(1, 3)
    case.doorbell(0)


def perf():
    case = Case("perf", "16 back-to-back 1 MiB objects of 2:1 data, RS(8,3) at 16 KiB")
    basic(case, 8, 3, 2, buffers=176, bufsize=147456, size=5)
    for index in range(16):
        case.put(0, gen.gen_2to1(1 << 20, 5000 + index))
    case.doorbell(0)
    return case


def perf_lrc():
    case = Case("perf_lrc", "16 back-to-back 1 MiB objects of 2:1 data, LRC(12,2,2) at 16 KiB")
    case.profile(0, 12, 4, l=2)
    case.pool(0, 256, 147456)
    case.policy(0, (0, 0, 2))
    case.queue(0, size=5)
    case.start()
    for index in range(16):
        case.put(0, gen.gen_2to1(1 << 20, 5000 + index))
    case.doorbell(0)
    return case


def arc_perf():
    case = Case("arc_perf", "16 back-to-back 1 MiB objects of 2:1 data into archive tiers, RS(8,3) "
                "at 16 KiB")
    case.profile(0, 8, 3)
    case.pool(0, 176, 147456)
    case.policy(0, (0, 0, 2, 1))
    case.queue(0, size=5)
    case.start()
    for index in range(16):
        case.put(0, gen.gen_2to1(1 << 20, 5000 + index))
    case.doorbell(0)
    return case


def size_reset():
    case = Case("size_reset", "a SIZE write clears the ring indices and sets the phase to 1")
    basic(case, 4, 2, 0, size=2)
    for index in range(4):
        case.put(0, mixed(3000 + 1000 * index, 2200 + index))
    for upto in (3, 6, 7):
        case.doorbell(0, upto)
        case.wait_cq(0)
        case.cq_consume(0)

    # seven completions leave CQ_TAIL at 3 with phase 0
    page = 0x1000
    case.wait(page + 0x38, 0x1F00, 0)
    case.reg(page + 0x14, 0)
    case.check(page + 0x1C, 0xFFFF, 3)
    case.check(page + 0x24, 0xFFFF, 3)
    case.reg(page + 0x10, 2)
    for offset in (0x18, 0x1C, 0x20, 0x24):
        case.check(page + offset, 0xFFFF, 0)

    # the next two commands complete at CQ slots 0 and 1 with phase 1
    case.reg(page + 0x14, 1 | (1 << 8))
    case.doorbell(0, 2)
    case.wait_cq(0)
    case.check(page + 0x1C, 0xFFFF, 2)
    return case


def prod_refill():
    case = Case("prod_refill", "PROD doorbells while a refill read is outstanding")
    case.profile(0, 4, 2)
    handles = case.pool(0, 14, prod=0)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.start()
    case.put(0, mixed(9000, 2250))
    case.put(0, mixed(12000, 2251))

    # ring entries 0 to 7 share one line, which answers late
    ring = case.dev.pools[0].ring
    case.slow(ring, ring + 64, 3000)
    case.run()
    case.reg(0x300C, 6)
    case.doorbell(0, 1)
    case.reg(0x300C, 8)
    case.reg(0x300C, 14)
    case.wait_cq(0)
    case.doorbell(0, 2)
    case.wait_cq(0)
    assert case.dev.completions[1].handles == handles[6:12]
    return case


def profile_busy():
    case = Case("profile_busy", "profile writes refused while a PUT using the profile runs")
    basic(case, 4, 2, 0)
    case.profile(1, 8, 3)
    case.put(0, mixed(60000, 2300))
    case.put(0, mixed(20000, 2301))
    case.doorbell(0, 1)

    # the test delays the first source segment, so the PUT holds its buffers meanwhile
    config = 4 | (2 << 8)
    coef = case.dev.profiles[0].coef[1][:4]
    word = int.from_bytes(bytes(coef), "little")
    case.wait(0x3018, 0x7F0000, 6 << 16)
    case.refused(0x4000, 8 | (3 << 8))
    case.refused(0x4050, 0x01020304)
    case.check(0x4000, 0x71F, config)
    case.check(0x4050, 0xFFFFFFFF, word)
    case.reg(0x4150, 0x05060708)
    case.check(0x4150, 0xFFFFFFFF, 0x05060708)
    case.check(0x3018, 0x7F0000, 6 << 16)

    # once it completes the same writes are taken
    case.wait_cq(0)
    case.wait(0x00C, 0x1F, 0)
    case.reg(0x4000, 8 | (3 << 8))
    case.reg(0x4050, 0x01020304)
    case.check(0x4000, 0x71F, 8 | (3 << 8))
    case.check(0x4050, 0xFFFFFFFF, 0x01020304)
    case.reg(0x4000, config)
    case.reg(0x4050, word)
    case.doorbell(0, 2)
    return case


# cycles from the SLVERR beat of an SQ fetch to the end of the STATUS read that shows RING_ERROR
RING_ERROR_BOUND = 40


def sq_error_credit():
    case = Case("sq_error_credit", "an SQ fetch error while PUTs with slow sources hold fifteen "
                "job slots")
    case.profile(0, 4, 2)
    case.pool(0, 96)
    case.policy(0, (0, 0, 0))
    case.queue(0)
    case.queue(1, size=3)
    case.start()
    sources = case.next[DATA_REGION]
    for index in range(15):
        case.put(0, mixed(100 + 135 * index, 2600 + index))
    case.latency(sources, case.next[DATA_REGION], 1500, 3000)
    for _ in range(7):
        case.put(1, b"", opcode=7, length=100, sglcnt=1)
    sq = case.dev.queues[1].sq
    case.error(sq, sq + SQE_BYTES, "r", 2)

    # the first fetch of queue 1 takes the last free slot and answers SLVERR
    case.doorbell(0)
    case.wait(0x00C, 0x1F, 15)
    case.doorbell(1)
    case.check_ring_error(1, RING_ERROR_BOUND)
    case.count_fetches(1)
    return case


def sq_head_reuse():
    case = Case("sq_head_reuse", "SQ entries written again once SQ_HEAD has passed them, with "
                "slow SQ reads")
    case.profile(0, 4, 2)
    case.pool(0, 48)
    case.policy(0, (0, 0, 0))
    case.queue(1, size=2)
    case.start()
    queue = case.dev.queues[1]
    case.latency(queue.sq, queue.sq + SQE_BYTES * queue.entries, 200, 500)
    for index in range(3):
        case.put(1, mixed(1000 + 500 * index, 2620 + index))

    # commands 4 to 6 go into SQ 3, 0 and 1 once SQ_HEAD reads 3
    later = []
    for index in range(3):
        source = mixed(1200 + 500 * index, 2630 + index)
        sgl, count = case.source(source)
        later.append(Command(1, 0, case.cmd_id, 0, len(source), CLOCK - 1_000_000, sgl, count,
                             case.record(), 0, 0))
        case.cmd_id += 1

    page = 0x1040
    case.doorbell(1, 3)
    case.check_head(1, 3)
    case.wait(page + 0x1C, 0xFFFF, 3)
    for slot, command in zip((3, 0, 1), later):
        case.rewrite(queue.sq + SQE_BYTES * slot, command.pack())
    case.count[1] = 6
    case.doorbell(1)
    case.wait(page + 0x24, 0xFFFF, 3)
    case.cq_consume(1)
    case.check_head(1, 6)
    case.wait_cq(1)
    return case


MSI_REGION = 0x0000_0000_7000_0000


def msi():
    case = Case("msi", "MSI by completion count and by time")
    case.profile(0, 4, 2)
    case.pool(0, 64)
    case.pool(1, 64)
    case.policy(0, (0, 0, 0))
    case.policy(1, (1, 0, 0))
    case.queue(0)
    case.queue(1)
    case.msi(0, MSI_REGION + 0x104, 0xC0DE0000, 3, 0xFFFFFF)
    case.msi(1, MSI_REGION + 0x208, 0xC0DE0001, 8, 40000)
    case.start()
    for index in range(6):
        case.put(0, mixed(2000 + 1500 * index, 2350 + index))
    for index in range(3):
        case.put(1, mixed(3000 + 2000 * index, 2360 + index), policy=1)
    case.doorbell(0)
    case.doorbell(1)
    return case


def disable_inflight(length=1 << 20):
    case = Case("disable_inflight", "a queue disabled while its jobs have 64 reads in flight")
    basic(case, 8, 3, 2, buffers=80, size=4)
    for index in range(6):
        case.put(0, gen.gen_2to1(length, 2400 + index))
    case.doorbell(0, 3)

    # disable with three jobs reading, then ring the doorbell for three more
    page = 0x1000
    case.wait(page + 0x38, 0x1F00, 3 << 8)
    case.wait_reads(64)
    case.reg(page + 0x14, 0)
    case.check(page + 0x38, 0x1F04, 3 << 8)
    case.doorbell(0)
    case.wait(page + 0x38, 0x4, 0x4)
    case.check(page + 0x38, 0x1F05, 0x4)
    case.check(page + 0x1C, 0xFFFF, 3)
    case.check(page + 0x24, 0xFFFF, 3)
    case.check(0x00C, 0x1F, 0)

    # enabled again, the remaining entries run
    case.reg(page + 0x14, 1 | (1 << 8))
    case.wait_cq(0)
    return case


def deep():
    case = Case("deep", "three back-to-back 1 MiB objects for a long memory latency")
    basic(case, 8, 3, 2, buffers=120, bufsize=147456, size=4)
    for index in range(3):
        case.put(0, gen.gen_2to1(1 << 20, 2500 + index))
    case.doorbell(0)
    return case


def pool_return_sets():
    case = Case("pool_return_sets", "sixteen failed PUTs return 128 buffers of pool 8, then PUTs to "
                "pool 0 and PUTs that take every buffer of pool 8")
    case.profile(0, 4, 2)
    case.profile(6, 6, 2)
    case.profile(7, 1, 3, replication(3))
    case.pool(0, 30, bufsize=16384)
    handles = case.pool(8, 192, bufsize=16384, size=8)
    case.policy(0, (0, 0, 0))
    case.policy(8, (8, 6, 0))
    case.policy(9, (8, 7, 0))
    case.queue(0)
    case.queue(1)
    case.start()

    # sixteen PUTs whose record writes answer SLVERR about 6,000 cycles after their address
    records = [case.record() for _ in range(16)]
    for index in range(16):
        case.put(index % 2, data("2to1", 500 + 2500 * index // 15, 2600 + index), policy=8,
                 record=records[index])
    case.error(records[0], records[-1] + 320, "w", 2)
    case.slow(records[0], records[-1] + 320, 5880)

    # three PUTs to pool 0, then four-way copies of one object that take all 192 buffers of pool 8
    for index in range(3):
        case.put(0, data("2to1", 500, 2620 + index))
    copy = data("random", 40, 2630)
    for index in range(48):
        case.put(index % 2, copy, policy=9)

    page = 0x3000 + 0x40 * 8
    case.run()
    case.wait(page + 0x18, 0x7F00, 64 << 8)
    case.dev.hold_returns()
    case.doorbell(0, 8)
    case.doorbell(1, 8)

    # all sixteen hold their buffers (held saturates at 127) and the store has refilled
    case.wait(page + 0x18, 0x7F7F00, 127 << 16 | 64 << 8)
    case.wait_cq(0)
    case.wait_cq(1)
    case.wait(0x00C, 0x1F, 0)
    case.dev.release_returns()
    failed = case.dev.completions[-16:]
    assert all(done.status == ST_DMA_ERROR for done in failed)
    assert sorted(h for done in failed for h in done.handles) == handles[:128]

    # the order between the two queues' admissions is free, so a failed job's shards may lie in
    # other buffers than the model's
    for done in failed:
        lengths = shard_lengths(done.clen, 6, UNIT_BYTES[0])
        for handle, length in zip(done.handles, lengths + [lengths[0]] * 2):
            case.dev.expect_unknown(handle, length)

    for index in range(3):
        if index:
            case.idle(2000)
        case.doorbell(0, 9 + index)
        case.wait_cq(0)
    assert [done.status for done in case.dev.completions[-3:]] == [ST_OK] * 3
    case.check(page + 0x18, 0x7F7F01, case.dev.read_reg(page + 0x18))

    # every copy is the same, so each of the 192 buffers must hold it whichever job it went to,
    # and none can have gone to two jobs. Only the handles in the records depend on the order.
    case.doorbell(0)
    case.doorbell(1)
    case.wait_cq(0)
    case.wait_cq(1)
    case.wait(0x00C, 0x1F, 0)
    copies = case.dev.completions[-48:]
    assert all(done.status == ST_OK for done in copies)
    assert sorted(h for done in copies for h in done.handles) == handles
    for done in copies:
        case.dev.expect_unknown(done.record + 64, 8 * 4)
    case.check(page + 0x18, 0x7F7F01, case.dev.read_reg(page + 0x18))
    case.check(page + 0x10, 0xFFFF, case.dev.read_reg(page + 0x10))
    return case


def cons_refill():
    case = Case("cons_refill", "CONS passes ring entries only once their refill read has returned")
    case.profile(0, 2, 1)
    first = case.pool(7, 7, bufsize=16384, size=3, prod=0)
    second = [first[-1] + 16384 * (1 + index) for index in range(7)]
    case.policy(7, (7, 0, 0))
    case.queue(0)
    case.start()
    for index, length in enumerate((100, 2000, 5000, 8000)):
        case.put(0, mixed(length, 2700 + index), policy=7)
    case.run()

    # the test's memory answers 200 cycles or more after the address, so the reads are still in
    # flight when CONS is read
    page = 0x3000 + 0x40 * 7
    pool = case.dev.pools[7]
    case.reg(page + 0x0C, 7)
    case.wait_reads(1)
    case.check(page + 0x10, 0xFFFF, 0)
    case.wait(page + 0x10, 0xFFFF, 7)
    pool.refill(case.dev.mem)

    # entries behind CONS written again, and the ring wrapped
    for entry, handle in zip((7, 0, 1, 2, 3, 4, 5), second):
        case.rewrite(pool.ring + 8 * entry, struct.pack("<Q", handle))
    case.reg(page + 0x0C, 6)
    case.wait_reads(1)
    case.check(page + 0x10, 0xFFFF, 7)

    for index in range(4):
        case.doorbell(0, index + 1)
        case.wait_cq(0)
    given = [h for done in case.dev.completions for h in done.handles]
    assert len(given) == 12 and set(given) < set(first + second)
    assert list(pool.store) == second[-2:]
    return case


CASES = {
    "rs42_u4k": code_case(4, 2, 0),
    "rs42_u8k": code_case(4, 2, 1),
    "rs42_u16k": code_case(4, 2, 2),
    "rs83_u4k": code_case(8, 3, 0),
    "rs83_u8k": code_case(8, 3, 1),
    "rs83_u16k": code_case(8, 3, 2),
    "sizes": sizes,
    "sgl": sgl,
    "wrr": wrr,
    "back_to_back": back_to_back,
    "stripe_edges": stripe_edges,
    "replication": replication_case,
    "too_large": too_large,
    "no_buffer": no_buffer,
    "one_pool": one_pool,
    "dr2": dr2,
    "invalid": invalid,
    "ring_wrap": ring_wrap,
    "tiers": tiers,
    "err_source_slverr": error_case("err_source_slverr", "SLVERR on a source read",
                                    err_source(2)),
    "err_source_decerr": error_case("err_source_decerr", "DECERR on a source read",
                                    err_source(3)),
    "err_list": error_case("err_list", "SLVERR on a list fetch", err_list),
    "err_short": error_case("err_short", "a list shorter than len", err_short),
    "err_shard": error_case("err_shard", "SLVERR on a shard write", err_shard),
    "err_record": error_case("err_record", "DECERR on the record write", err_record),
    "err_cq": error_case("err_cq", "SLVERR on a CQ write stops the queue", err_cq),
    "err_sq": error_case("err_sq", "DECERR on an SQ fetch stops the queue", err_sq),
    "perf": perf,
    "perf_lrc": perf_lrc,
    "arc_perf": arc_perf,
    "size_reset": size_reset,
    "prod_refill": prod_refill,
    "profile_busy": profile_busy,
    "msi": msi,
    "disable_inflight": disable_inflight,
    "disable_inflight_large": lambda: disable_inflight(1 << 19),
    "deep": deep,
    "sq_error_credit": sq_error_credit,
    "sq_head_reuse": sq_head_reuse,
    "pool_return_sets": pool_return_sets,
    "cons_refill": cons_refill,
}

LARGE = {"sizes", "perf", "perf_lrc", "dr2", "disable_inflight_large", "deep"}
