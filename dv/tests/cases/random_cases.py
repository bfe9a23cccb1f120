"""Constrained-random mixes of the four calls, and the reset, disable and MSI scenarios."""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from enmodel import archive, gen, lrc  # noqa: E402
from enmodel.block import compress_object  # noqa: E402
from enmodel.case import CLOCK, Case  # noqa: E402
from enmodel.device import SQE_BYTES  # noqa: E402
from enmodel.readpath import Record  # noqa: E402
from enmodel.stripe import UNIT_BYTES, replication, shard_lengths  # noqa: E402
from get_cases import shards_of  # noqa: E402
from put_cases import mixed  # noqa: E402

SECOND = 1_000_000_000
MARGIN = SECOND // 4
ALLOC_QUEUES = (0, 1, 2)
READ_QUEUES = (0, 1, 2, 3, 4)
REPL_PROFILE = 7
FIRST_SPARE_POOL = 6
MSI_REGION = 0x0000_0000_7000_0000

# (k, m, l) of locally repairable profiles whose groups divide k
LRC_SHAPES = [(12, 4, 2), (8, 4, 2), (6, 4, 3), (16, 4, 2), (10, 3, 2), (4, 3, 1), (9, 4, 3)]


def entry_of(case, sgl):
    """Address and length of a list entry."""
    return case.dev.mem.read_u64(sgl), case.dev.mem.read_u64(sgl + 8) & 0xFFFFFFFF


def record_of(case, address):
    return Record.unpack(case.dev.mem.read(address, 320))


def line_in(rng, address, length):
    """A random 64-byte line overlapping [address, address + length)."""
    first = address // 64
    last = (address + max(length, 1) - 1) // 64
    line = rng.randint(first, last) * 64
    return line, line + 64


class Mix:
    """Profiles, pools and policies of a random case, and the objects it has stored."""

    def __init__(self, case, rng, readable=None, archive=False, lrc=False):
        self.case = case
        self.rng = rng
        self.readable = readable
        self.archive = archive
        self.lrc = lrc
        self.thresholds = {}
        self.tiers = {}
        self.spare_pool = FIRST_SPARE_POOL
        self.spare_handles = {}
        self.next_policy = 0
        self.corrupted = set()
        self.candidates = set()
        self.written = []

    # configuration
    def profiles(self):
        rng = self.rng
        codes = [(rng.randint(1, 16), rng.randint(0, 4)) for _ in range(REPL_PROFILE)]
        codes[rng.randrange(REPL_PROFILE)] = (16, 4)
        codes[rng.randrange(REPL_PROFILE)] = (rng.randint(2, 12), 0)
        codes = [code + (0,) for code in codes]
        if self.lrc:
            codes[rng.randrange(REPL_PROFILE)] = LRC_SHAPES[0]
            codes[rng.randrange(REPL_PROFILE)] = rng.choice(LRC_SHAPES)
        self.codes = codes
        for index, (k, m, l) in enumerate(codes):
            if l:
                self.case.profile(index, k, m, lrc.lrc_matrix(k, m, l), l=l)
            else:
                self.case.profile(index, k, m)
        copies = rng.randint(1, 3)
        self.case.profile(REPL_PROFILE, 1, copies, replication(copies))
        self.codes.append((1, copies, 0))

    def pools(self):
        # each pool is taken from by one queue and one call kind, because the block and the
        # model may order the allocations of concurrent jobs differently
        for queue in ALLOC_QUEUES:
            self.case.pool(queue, 200)
            self.case.pool(3 + queue, 120, (1 << 20) >> queue)

    def entry(self, pool):
        entry = (pool, self.rng.randrange(REPL_PROFILE), self.rng.randint(0, 2))
        return entry + (self.rng.randint(0, 1),) if self.archive else entry + (0,)

    def clen(self, data, fmt):
        obj = compress_object(data)
        return len(archive.encode_object(obj) if fmt else obj)

    def policy(self, queue, pool=None, small=None):
        """Tiers 0 and 1 in the PUT pool of queue, tiers 2 and 3 in its MIGRATE pool, unless a
        pool of its own is given."""
        rng = self.rng
        index = self.next_policy
        self.next_policy += 1
        if pool is None:
            tiers = [self.entry(queue), self.entry(queue), self.entry(3 + queue),
                     self.entry(3 + queue)]
        else:
            tiers = [self.entry(pool)] * 4
        first = rng.randint(2, 6) * SECOND
        second = first * rng.randint(3, 5)
        thresholds = (0, first, second, second * rng.randint(3, 5))
        if small is None:
            small = rng.choice([0, 0, rng.randint(1, 9000)])
        self.case.policy(index, tiers, thresholds=thresholds, small=small,
                         repl=REPL_PROFILE if small else 0)
        self.thresholds[index] = thresholds
        self.tiers[index] = tiers
        return index

    def spare(self):
        """A pool used by one allocation only, for a job whose writes fail."""
        pool = self.spare_pool
        assert pool < 16, "no spare pool left"
        self.spare_pool += 1
        self.spare_handles[pool] = self.case.pool(pool, 24)
        return pool

    def ctime(self, policy, tier):
        """A creation time whose age lies inside tier, away from its thresholds."""
        thresholds = self.thresholds[policy] + (2 * self.thresholds[policy][3],)
        low = thresholds[tier] + MARGIN
        age = self.rng.randint(low, thresholds[tier + 1] - MARGIN)
        return CLOCK - age

    # objects
    def length(self):
        draw = self.rng.random()
        if draw < 0.55:
            return self.rng.randint(1, 8000)
        if draw < 0.9:
            return self.rng.randint(8001, 100000)
        return self.rng.randint(100001, 300000)

    def data(self, length):
        return mixed(length, self.rng.randrange(1 << 20))

    def store(self, length=None, policy=0, tier=0, now_tier=None, failed=0):
        """An object placed in memory, with failed shards failing their CRC."""
        data = self.data(length or self.length())
        pool, profile, unit, fmt = self.tiers[policy][tier]
        ctime = self.ctime(policy, tier if now_tier is None else now_tier)
        record = self.case.store(data, profile, unit, policy=policy, tier=tier, pool=pool,
                                 ctime=ctime, fmt=fmt)
        self.degrade(record, failed)
        return record, len(data)

    def degrade(self, record, count, after_image=False):
        stored = record_of(self.case, record)
        shards = self.rng.sample(range(stored.k + stored.m), min(count, stored.k + stored.m))
        lengths = stored.lengths()
        for shard in shards:
            if not lengths[shard]:
                continue
            address = stored.handles[shard] + self.rng.randrange(lengths[shard])
            value = bytes([self.case.dev.mem.read(address, 1)[0] ^ 0x3C])
            if after_image:
                self.case.rewrite(address, value)
            else:
                self.case.poke(address, value)
            self.corrupted.add(record)

    def pick(self, queue, record, length):
        """The record to read back: itself where an earlier build of the case found it written,
        and one time in eight where it was not; otherwise a record written through the same
        queue, so that a MIGRATE of it takes from the same pools."""
        self.candidates.add(record)
        chance = self.rng.random()
        if self.readable is None or record in self.readable or chance < 0.125:
            return record, length
        written = [(item[1], item[2]) for item in self.written
                   if item[0] == queue and item[1] in self.readable]
        return self.rng.choice(written) if written else (record, length)

    def failures(self, m):
        """Shards to fail: mostly within m, sometimes one more."""
        return self.rng.choice([0, 0, 0, min(m, 1), m, m + 1])

    def erase(self, record):
        """Named erasures; a record written later by the block gets up to two of 20 shards."""
        stored = record_of(self.case, record)
        if stored.version != 1:
            return shards_of(self.rng.sample(range(20), self.rng.choice([0, 0, 1, 2])))
        count = self.rng.choice([0, 0, 1, stored.m, stored.m + 1])
        return shards_of(self.rng.sample(range(stored.k + stored.m),
                                         min(count, stored.k + stored.m)))

    def destination(self, length):
        rng = self.rng
        if rng.random() < 0.5:
            return self.case.destination(length)
        segments = [(rng.randint(0, 200), rng.randint(1, max(1, length)))
                    for _ in range(rng.randint(1, 4))]
        return self.case.destination(length, segments, spare=rng.randint(0, 1))

    # commands
    def get(self, queue, record, length, error=None):
        case = self.case
        destination = self.destination(length)
        if error == "dest":
            sgl, _ = destination
            low, high = line_in(self.rng, *entry_of(case, sgl))
            case.error(low, high, "w", self.rng.choice([2, 3]))
        elif error == "list":
            sgl, count = destination
            low, high = line_in(self.rng, sgl, 16 * count)
            case.error(low, high, "r", self.rng.choice([2, 3]))
        case.get(queue, record, length, destination, erase=self.erase(record))

    def scrub(self, queue, record, length):
        self.case.scrub(queue, record, length, self.rng.randint(1, 5))

    def migrate(self, queue, record, length):
        case = self.case
        target = case.migrate(queue, record, length, erase=self.erase(record))
        case.originals[target] = case.originals.get(record)
        return target

    def put(self, queue, policy, tier, length=None, error=None):
        case = self.case
        data = self.data(length or self.length())
        record = case.record()
        ctime = self.ctime(policy, tier)
        segments = None
        if self.rng.random() < 0.4:
            segments = [(self.rng.randint(0, 100), self.rng.randint(1, max(1, len(data) // 2)))
                        for _ in range(self.rng.randint(1, 3))]
        slot = case.put(queue, data, policy=policy, ctime=ctime, record=record,
                        segments=segments)
        case.originals[record] = data
        if error == "source":
            sgl = case.dev.mem.read_u64(case.dev.queues[queue].sq + SQE_BYTES * slot + 24)
            low, high = line_in(self.rng, *entry_of(case, sgl))
            case.error(low, high, "r", self.rng.choice([2, 3]))
        elif error == "shard":
            pool, profile, unit, fmt = self.tiers[policy][0]
            self.shard_error(pool, profile, unit, self.clen(data, fmt))
        return record

    def shard_error(self, pool, profile, unit, clen):
        """A write error on one line of a shard in the first buffers of a fresh pool."""
        k, m, _ = self.codes[profile]
        lengths = shard_lengths(clen, k, UNIT_BYTES[unit])
        lengths += [lengths[0]] * m
        shard = self.rng.choice([j for j, size in enumerate(lengths) if size])
        low, high = line_in(self.rng, self.spare_handles[pool][shard], lengths[shard])
        self.case.error(low, high, "w", self.rng.choice([2, 3]))


def reads_error(mix, record):
    """A read error on the record or on one line of one shard of a stored object."""
    case, rng = mix.case, mix.rng
    if rng.random() < 0.4:
        case.error(record, record + 320, "r", rng.choice([2, 3]))
        return
    stored = record_of(case, record)
    lengths = stored.lengths()
    shard = rng.choice([j for j in range(stored.k + stored.m) if lengths[j]])
    low, high = line_in(rng, stored.handles[shard], lengths[shard])
    case.error(low, high, "r", rng.choice([2, 3]))


def settle(case, queues):
    for queue in sorted(queues):
        case.wait_cq(queue)
    case.wait(0x00C, 0x1F, 0)


def random_mix(seed, puts=10, reads=10, migrates=4, errors=0, large=1, readable=None,
               archive=False, lrc=False):
    rng = random.Random(seed)
    text = "random PUT, GET, SCRUB and MIGRATE traffic with AXI errors"
    if archive:
        text += ", archive tiers among them"
    if lrc:
        text += ", locally repairable profiles among them"
    case = Case(f"random_{seed}", text)
    mix = Mix(case, rng, readable, archive, lrc)
    mix.profiles()
    mix.pools()
    policies = {queue: [mix.policy(queue) for _ in range(3)] for queue in ALLOC_QUEUES}
    for queue in READ_QUEUES:
        case.queue(queue, weight=rng.randint(1, 4))
    case.start()
    kinds = ["source", "shard", "get", "scrub", "migrate", "migrate_write", "dest", "list"]
    planned = kinds + [rng.choice(kinds) for _ in range(errors)]

    # stored objects for reads and MIGRATEs
    stored = []
    for _ in range(reads):
        queue = rng.choice(ALLOC_QUEUES)
        policy = rng.choice(policies[queue])
        _, m, _ = mix.codes[mix.tiers[policy][0][1]]
        stored.append(mix.store(policy=policy, failed=mix.failures(m)))
    moving = []
    for _ in range(migrates):
        queue = rng.choice(ALLOC_QUEUES)
        policy = rng.choice(policies[queue])
        old = rng.randint(0, 1)
        now = rng.choice([2, 3, 3, old])
        _, m, _ = mix.codes[mix.tiers[policy][old][1]]
        record, length = mix.store(policy=policy, tier=old, now_tier=now,
                                   failed=rng.choice([0, 0, m, m + 1]))
        moving.append((queue, record, length))

    # allocating jobs whose writes fail, each on a pool of its own
    failing = []
    for kind in planned:
        queue = rng.choice(ALLOC_QUEUES)
        if kind in ("source", "shard"):
            policy = mix.policy(queue, pool=mix.spare(), small=0)
            failing.append(("put", queue, policy, kind))
        elif kind == "migrate_write":
            policy = mix.policy(queue, pool=mix.spare(), small=0)
            pool, profile, unit, fmt = mix.tiers[policy][0]
            data = mix.data(rng.randint(1000, 120000))
            record = case.store(data, profile, unit, policy=policy, tier=0, pool=pool,
                                ctime=mix.ctime(policy, 2), fmt=fmt)
            mix.shard_error(pool, profile, unit, mix.clen(data, fmt))
            failing.append(("migrate", queue, record, len(data)))
        elif kind in ("dest", "list"):
            record, length = mix.store(length=rng.randint(1, 150000))
            failing.append(("get", rng.choice(READ_QUEUES), record, length, kind))
        else:
            record, length = mix.store(length=rng.randint(1, 150000))
            reads_error(mix, record)
            failing.append((kind, rng.choice(READ_QUEUES), record, length))

    # every command is written before the first doorbell, and each pass rings up to its own
    first = []
    for index in range(puts):
        queue = rng.choice(ALLOC_QUEUES)
        length = rng.randint(1 << 20, 2 << 20) if index < large else None
        first.append(("put", queue, rng.choice(policies[queue]), rng.randint(0, 1), length))
    for record, length in stored:
        first.append((rng.choice(["get", "get", "scrub"]), rng.choice(READ_QUEUES), record,
                      length))
    for queue, record, length in moving:
        first.append(("migrate", queue, record, length))
    first += failing
    rng.shuffle(first)
    made = [issue(mix, job) for job in first]
    counts = [list(case.count)]

    # second pass: reads and MIGRATEs of what the first stored, and more PUTs
    second = []
    damaged = []
    mix.written = [(queue, record, length) for kind, queue, record, length in made
                   if kind in ("put", "migrate")]
    for kind, queue, record, length in made:
        if kind in ("put", "migrate"):
            record, length = mix.pick(queue, record, length)
        if kind == "put":
            second.append((rng.choice(["get", "get", "scrub"]), rng.choice(READ_QUEUES), record,
                           length))
            if rng.random() < 0.3:
                damaged.append(record)
            if rng.random() < 0.3:
                second.append(("migrate", queue, record, length))
        elif kind == "migrate":
            second.append(("get", rng.choice(READ_QUEUES), record, length))
    for _ in range(puts // 2):
        queue = rng.choice(ALLOC_QUEUES)
        second.append(("put", queue, rng.choice(policies[queue]), rng.randint(0, 1), None))
    rng.shuffle(second)
    made = [issue(mix, job) for job in second]
    counts.append(list(case.count))

    # third pass: the second pass's PUTs and MIGRATEs read back
    mix.written += [(queue, record, length) for kind, queue, record, length in made
                    if kind in ("put", "migrate")]
    for kind, queue, record, length in made:
        if kind in ("put", "migrate"):
            record, length = mix.pick(queue, record, length)
            issue(mix, (rng.choice(["get", "get", "scrub"]), rng.choice(READ_QUEUES), record,
                        length))
    counts.append(list(case.count))

    rung = [0] * len(case.count)
    for number, upto in enumerate(counts):
        if number == 1:
            for record in damaged:
                if record_of(case, record).version == 1:
                    mix.degrade(record, rng.randint(1, 2), after_image=True)
        used = [queue for queue in READ_QUEUES if upto[queue] > rung[queue]]
        for queue in used:
            case.doorbell(queue, upto[queue])
            rung[queue] = upto[queue]
        if number < len(counts) - 1:
            settle(case, used)
    case.corrupted = mix.corrupted
    case.candidates = mix.candidates
    return case


def settled(build, rounds=3):
    """Builds a case until its reads follow the outcomes of the same build: each round runs the
    model and passes on which written records read back valid. The first pass of every round is
    the same, so the third round reads what the second one wrote."""
    readable = None
    for _ in range(rounds - 1):
        case = build(readable)
        case.run()
        readable = {record for record in case.candidates
                    if record_of(case, record).valid(case.dev.profiles)}
    return build(readable)


def issue(mix, job):
    kind, queue = job[0], job[1]
    if kind == "put":
        if len(job) == 4:
            record = mix.put(queue, job[2], 0, error=job[3])
        else:
            record = mix.put(queue, job[2], job[3], length=job[4])

        # the record write of a PUT can be out before its shard write fails, so that record
        # is never read back
        if len(job) == 4 and job[3] == "shard":
            kind = "lost"
        return kind, queue, record, len(mix.case.originals[record])
    if kind == "get":
        mix.get(queue, job[2], job[3], error=job[4] if len(job) > 4 else None)
    elif kind == "scrub":
        mix.scrub(queue, job[2], job[3])
    else:
        return kind, queue, mix.migrate(queue, job[2], job[3]), job[3]
    return kind, queue, job[2], job[3]


def two_tier(put_pool, migrate_pool, profiles=(0, 1), formats=(0, 0)):
    """Tiers 0 and 1 in put_pool at 16 KiB, tiers 2 and 3 in migrate_pool at 4 KiB."""
    return [(put_pool, profiles[0], 2, formats[0]), (put_pool, profiles[0], 2, formats[0]),
            (migrate_pool, profiles[1], 0, formats[1]), (migrate_pool, profiles[1], 0, formats[1])]


THRESHOLDS = (0, 2 * SECOND, 10 * SECOND, 50 * SECOND)


def moved_ctime():
    return CLOCK - 20 * SECOND


# reset with every call kind in flight
def random_reset(formats=(0, 0)):
    name = "random_arc_reset" if any(formats) else "random_reset"
    text = "reset with a PUT, GET, SCRUB and MIGRATE in flight"
    case = Case(name, text + (", archive tiers" if any(formats) else ""))
    case.profile(0, 8, 3)
    case.profile(1, 4, 2)
    case.pool(0, 64)
    case.pool(1, 32)
    case.policy(0, two_tier(0, 1, formats=formats), thresholds=THRESHOLDS)
    for queue in range(4):
        case.queue(queue)
    case.start()
    rng = random.Random(4400)

    # long reads beside a short PUT, so the first completion leaves the others running
    degraded = case.store(gen.gen_2to1(400000, 4401), 0, 2, fmt=formats[0])
    address = record_of(case, degraded).handles[1] + 777
    case.poke(address, bytes([case.dev.mem.read(address, 1)[0] ^ 0x11]))
    scrubbed = case.store(gen.gen_2to1(400000, 4402), 0, 2, fmt=formats[0])
    moving = case.store(gen.gen_2to1(400000, 4403), 0, 2, ctime=moved_ctime(), fmt=formats[0])
    short = mixed(3000, 4404)
    first = case.record()
    case.put(0, short, record=first, ctime=CLOCK - SECOND)
    case.originals[first] = short
    data = gen.gen_2to1(300000, 4405)
    second = case.record()
    case.put(0, data, record=second, ctime=CLOCK - SECOND)
    case.originals[second] = data
    case.get(1, degraded, 400000, case.destination(400000, [(rng.randint(0, 63), 65536)]),
             erase=shards_of([4]))
    case.scrub(2, scrubbed, 400000, 3)
    target = case.migrate(3, moving, 400000, erase=shards_of([2]))
    case.originals[target] = case.originals[moving]

    # the PUT and the MIGRATE read back once everything before them completed
    case.get(1, second, len(data), case.destination(len(data), [(5, 100000)]),
             erase=shards_of([0, 9]))
    case.get(1, target, 400000)
    case.scrub(2, second, len(data), 2)
    for queue in (1, 2, 3):
        case.doorbell(queue, 1)
    case.wait(0x00C, 0x1F, 3)
    case.doorbell(0, 2)
    settle(case, range(4))
    case.doorbell(1)
    case.doorbell(2)
    case.busy_at_reset = [0, 1, 2, 3]
    return case


# a queue disabled with reads in flight
def disable_get(length=1 << 20):
    case = Case("disable_get", "a queue disabled while its PUT, GET and SCRUB have 64 reads out")
    case.profile(0, 8, 3)
    case.pool(0, 80)
    case.policy(0, (0, 0, 2))
    case.queue(0, size=4)
    case.start()
    seed = 4500
    for number in range(2):
        case.put(0, gen.gen_2to1(length, seed))
        record = case.store(gen.gen_2to1(length, seed + 1), 0, 2)
        case.get(0, record, length, case.destination(length, [(0, 262144)]),
                 erase=shards_of([number, 9]))
        case.scrub(0, case.store(gen.gen_2to1(length, seed + 2), 0, 2), length, 2)
        seed += 3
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


# MSI over every call kind
def msi_calls():
    case = Case("msi_calls", "MSI by count and by time over GET, SCRUB and MIGRATE completions")
    case.profile(0, 4, 2)
    case.profile(1, 8, 3)
    for pool in range(5):
        case.pool(pool, 40)
    tiers = {0: two_tier(0, 2), 1: two_tier(1, 3, (1, 0)), 2: two_tier(0, 4)}
    for policy, entries in tiers.items():
        case.policy(policy, entries, thresholds=THRESHOLDS)
    for queue in range(3):
        case.queue(queue, weight=queue + 1)
    case.msi(0, MSI_REGION + 0x040, 0xC0DE1000, 4, 0xFFFFFF)
    case.msi(1, MSI_REGION + 0x0C8, 0xC0DE1001, 3, 0xFFFFFF)
    case.msi(2, MSI_REGION + 0x1FC, 0xC0DE1002, 16, 60000)
    case.start()
    rng = random.Random(4600)
    plans = {0: ["put", "get", "scrub", "migrate", "put", "get", "scrub", "migrate"],
             1: ["get", "migrate", "put", "scrub", "put", "get"],
             2: ["get", "scrub", "migrate"]}
    for queue, kinds in plans.items():
        for kind in kinds:
            length = rng.randint(1, 40000)
            data = mixed(length, rng.randrange(1 << 20))
            if kind == "put":
                record = case.record()
                case.put(queue, data, policy=queue, record=record, ctime=CLOCK - SECOND)
                case.originals[record] = data
                continue
            moved = kind == "migrate" and rng.random() < 0.7
            record = case.store(data, queue % 2, 2 if queue % 2 == 0 else 0, policy=queue,
                                ctime=moved_ctime() if moved else CLOCK - SECOND)
            if kind == "get":
                case.get(queue, record, length, erase=shards_of([rng.randrange(6)]))
            elif kind == "scrub":
                case.scrub(queue, record, length, 2)
            else:
                target = case.migrate(queue, record, length)
                case.originals[target] = data
    for queue in plans:
        case.doorbell(queue)
    return case


CASES = {
    "random_1": lambda: settled(lambda readable: random_mix(101, readable=readable, lrc=True)),
    "random_2": lambda: settled(lambda readable: random_mix(202, puts=12, reads=8, migrates=5,
                                                            errors=1, readable=readable, lrc=True)),
    "random_3": lambda: settled(lambda readable: random_mix(303, puts=8, reads=12, migrates=4,
                                                            errors=2, readable=readable)),
    "random_reset": random_reset,
    "random_arc_1": lambda: settled(lambda readable: random_mix(406, readable=readable,
                                                                archive=True)),
    "random_arc_2": lambda: settled(lambda readable: random_mix(505, puts=10, reads=10,
                                                                migrates=6, errors=1,
                                                                readable=readable, archive=True,
                                                                lrc=True)),
    "random_arc_reset": lambda: random_reset((1, 0)),
    "disable_get": disable_get,
    "msi_calls": msi_calls,
}
