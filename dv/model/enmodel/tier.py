"""Tier rule, replication profile, buffer fit and pool stores."""

from collections import deque
from dataclasses import dataclass, field

from .block import worst_case_clen
from .stripe import UNIT_BYTES, max_clen

MASK64 = (1 << 64) - 1
STORE_DEPTH = 64
REFILL_ENTRIES = 8
FORMAT_BIT = 12

ST_OK = 0
ST_INVALID = 1
ST_TOO_LARGE = 2
ST_NO_BUFFER = 3
ST_POOL_ERROR = 4
ST_DMA_ERROR = 5
ST_UNRECOVERABLE = 6
ST_DATA_CORRUPT = 7
ST_UNCHANGED = 8
ST_SINGULAR = 9

STATUS_NAMES = ["OK", "INVALID", "TOO_LARGE", "NO_BUFFER", "POOL_ERROR", "DMA_ERROR",
                "UNRECOVERABLE", "DATA_CORRUPT", "UNCHANGED", "SINGULAR"]


def age(clock, ctime):
    return clock - ctime if clock >= ctime else 0


def tier_of(object_age, thresholds):
    """Highest i with age >= threshold i, and 0 below threshold 0."""
    chosen = 0
    for index, threshold in enumerate(thresholds):
        if object_age >= threshold:
            chosen = index
    return chosen


def threshold_margin(object_age, thresholds):
    """How far the age can grow before it crosses a threshold it is below."""
    above = [threshold - object_age for threshold in thresholds if threshold > object_age]
    return min(above, default=1 << 64)


@dataclass
class Profile:
    k: int = 0
    m: int = 0
    coef: list = field(default_factory=lambda: [[0] * 16 for _ in range(4)])
    l: int = 0

    @property
    def valid(self):
        return 1 <= self.k <= 16 and 0 <= self.m <= 4 and self.l <= self.m

    def matrix(self):
        return [row[:self.k] for row in self.coef[:self.m]]


@dataclass
class TierEntry:
    pool: int = 0
    profile: int = 0
    unit: int = 0
    format: int = 0

    @classmethod
    def decode(cls, word):
        return cls(word & 0xF, (word >> 4) & 0x7, (word >> 8) & 0x3, (word >> FORMAT_BIT) & 1)

    def encode(self):
        return self.pool | (self.profile << 4) | (self.unit << 8) | (self.format << FORMAT_BIT)


@dataclass
class Policy:
    thresholds: list = field(default_factory=lambda: [0, 0, 0, 0])
    tiers: list = field(default_factory=lambda: [TierEntry() for _ in range(4)])
    small: int = 0
    repl: int = 0
    valid: bool = False


@dataclass
class Pool:
    ring: int = 0
    size: int = 0
    prod: int = 0
    cons: int = 0
    bufsize: int = 0
    enabled: bool = False
    failed: bool = False
    store: deque = field(default_factory=deque)

    def ring_count(self):
        if not self.size:
            return 0
        return (self.prod - self.cons) % (1 << self.size)

    def available(self):
        return len(self.store) + self.ring_count()

    def take(self, memory, count):
        """Handles in store order, refilling from the ring as the block does."""
        handles = []
        while len(handles) < count:
            if not self.store:
                self.refill(memory)
            handles.append(self.store.popleft())
        return handles

    def refill(self, memory):
        """Ring reads of up to 8 entries, none past the ring's end or above the store depth."""
        while self.enabled and not self.failed:
            count = min(REFILL_ENTRIES, self.ring_count(), (1 << self.size) - self.cons)
            if count == 0 or len(self.store) + count > STORE_DEPTH:
                return
            for _ in range(count):
                self.store.append(memory.read_u64(self.ring + 8 * self.cons))
                self.cons = (self.cons + 1) % (1 << self.size)

    def give_back(self, handles):
        self.store.extend(handles)


@dataclass
class Placement:
    status: int
    tier: int = 0
    profile: int = 0
    unit: int = 0
    pool: int = 0
    k: int = 0
    m: int = 0
    margin: int = 0
    format: int = 0
    l: int = 0


def place(policy, profiles, pools, length, clock, ctime):
    """Admission of a PUT: tier, profile, unit and pool, or the status that ends it."""
    object_age = age(clock, ctime)
    tier = tier_of(object_age, policy.thresholds)
    entry = policy.tiers[tier]
    small = length < policy.small
    profile_index = policy.repl if small else entry.profile
    profile = profiles[profile_index]
    result = Placement(ST_OK, tier, profile_index, entry.unit, entry.pool, profile.k, profile.m,
                       threshold_margin(object_age, policy.thresholds), entry.format, profile.l)

    # checks in order of priority
    pool = pools[entry.pool]
    if not policy.valid or entry.unit == 3 or not profile.valid or (small and profile.k != 1):
        result.status = ST_INVALID
    elif worst_case_clen(length) > max_clen(pool.bufsize, profile.k, UNIT_BYTES[entry.unit]):
        result.status = ST_TOO_LARGE
    elif not pool.enabled or pool.failed:
        result.status = ST_POOL_ERROR
    elif pool.available() < profile.k + profile.m:
        result.status = ST_NO_BUFFER
    return result


def place_migrate(policy, profiles, pools, length, clen, clock, ctime, old_tier):
    """Admission of a MIGRATE: UNCHANGED when the tier stays, else the placement of a PUT with
    the stored clen, rounded for the new stripe, in place of the worst case."""
    result = place(policy, profiles, pools, length, clock, ctime)
    if result.status == ST_INVALID:
        return result
    if result.tier == old_tier:
        result.status = ST_UNCHANGED
        return result
    pool = pools[result.pool]
    if clen > max_clen(pool.bufsize, result.k, UNIT_BYTES[result.unit]):
        result.status = ST_TOO_LARGE
    elif not pool.enabled or pool.failed:
        result.status = ST_POOL_ERROR
    elif pool.available() < result.k + result.m:
        result.status = ST_NO_BUFFER
    else:
        result.status = ST_OK
    return result
