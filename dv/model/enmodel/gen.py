"""Seeded test data: the 2:1 sequence generator and the ratio corpus."""

import struct

MASK64 = (1 << 64) - 1
BLOCK_BYTES = 65536


def splitmix64(value):
    value = (value + 0x9E3779B97F4A7C15) & MASK64
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return value ^ (value >> 31)


class Rng:
    """xorshift64* seeded through splitmix64."""

    def __init__(self, seed):
        self.state = splitmix64(seed & MASK64) or 1

    def next64(self):
        x = self.state
        x ^= x >> 12
        x ^= (x << 25) & MASK64
        x ^= x >> 27
        self.state = x
        return (x * 0x2545F4914F6CDD1D) & MASK64

    def below(self, bound):
        """Value in 0 .. bound - 1 from the high 32 bits (multiply-shift, no rejection)."""
        return ((self.next64() >> 32) * bound) >> 32

    def between(self, low, high):
        return low + self.below(high - low + 1)

    def chance(self, numerator, denominator):
        return self.below(denominator) < numerator

    def bytes(self, count):
        words = (count + 7) // 8
        out = struct.pack(f"<{words}Q", *[self.next64() for _ in range(words)])
        return out[:count]


# 2:1 sequence profile
LIT_MAX = 28
MATCH_SHORT = (4, 36)
MATCH_LONG = (37, 200)
LONG_PER_16 = 1
NEAR_MAX = 1024
NEAR_PER_4 = 3


def _sequence_block(rng, size):
    out = bytearray()
    while len(out) < size:
        literals = rng.between(0, LIT_MAX)
        out += rng.bytes(literals)
        if rng.chance(LONG_PER_16, 16):
            match = rng.between(*MATCH_LONG)
        else:
            match = rng.between(*MATCH_SHORT)
        if not out:
            out += rng.bytes(1)
        if rng.chance(NEAR_PER_4, 4):
            offset = rng.between(1, min(NEAR_MAX, len(out)))
        else:
            offset = rng.between(1, len(out))
        start = len(out) - offset
        if match <= offset:
            out += out[start:start + match]
        else:
            out += (out[start:] * (match // offset + 1))[:match]
    return bytes(out[:size])


def gen_2to1(length, seed):
    """Data that the lz4 library compresses about 2:1 in 64 KiB blocks."""
    rng = Rng(seed)
    blocks = []
    remaining = length
    while remaining > 0:
        size = min(BLOCK_BYTES, remaining)
        blocks.append(_sequence_block(rng, size))
        remaining -= size
    return b"".join(blocks)


# corpus
LEVELS = ["DEBUG"] * 2 + ["INFO"] * 12 + ["WARN"] * 1 + ["ERROR"] * 1
COMPONENTS = ["gateway", "placer", "scrubber", "indexer", "journal", "fetcher", "auth", "gc"]
WORDS = ["object", "stored", "read", "miss", "retry", "shard", "pool", "commit", "open",
         "closed", "latency", "bucket", "request", "done", "queue", "timeout", "ok",
         "compact", "flush", "segment", "replica", "lease", "renewed", "expired"]
DIRS = ["data", "var", "srv", "cache", "tmp", "index", "meta", "blobs"]
OPS = ["put", "get", "delete", "list", "head", "copy"]
TAGS = ["hot", "cold", "warm", "archive", "eu", "us", "ap", "ssd", "hdd", "nvme"]


def _path(rng):
    depth = rng.between(2, 4)
    parts = [DIRS[rng.below(len(DIRS))] for _ in range(depth)]
    return "/" + "/".join(parts) + f"/f{rng.below(4096):04x}.dat"


def _words(rng, low, high):
    return " ".join(WORDS[rng.below(len(WORDS))] for _ in range(rng.between(low, high)))


def gen_logs(length, seed):
    rng = Rng(seed)
    stamp = 1_700_000_000_000
    lines = []
    size = 0
    while size < length:
        stamp += rng.between(0, 2500)
        seconds, millis = divmod(stamp, 1000)
        minutes, second = divmod(seconds, 60)
        hours, minute = divmod(minutes, 60)
        day, hour = divmod(hours, 24)
        line = (f"d{day:05d} {hour:02d}:{minute:02d}:{second:02d}.{millis:03d} "
                f"{LEVELS[rng.below(len(LEVELS))]:<5} "
                f"[{COMPONENTS[rng.below(len(COMPONENTS))]}] {_path(rng)} {_words(rng, 2, 7)} "
                f"id={rng.below(1 << 20)} us={rng.below(100000)}\n")
        lines.append(line)
        size += len(line)
    return "".join(lines).encode()[:length]


def gen_json(length, seed):
    rng = Rng(seed)
    records = []
    size = 0
    ident = rng.below(1 << 24)
    while size < length:
        ident += rng.between(1, 3)
        tags = ", ".join(f'"{TAGS[rng.below(len(TAGS))]}"' for _ in range(rng.between(0, 3)))
        record = (f'{{"id": {ident}, "user": "u{rng.below(5000):05d}", '
                  f'"op": "{OPS[rng.below(len(OPS))]}", "bytes": {rng.below(1 << 30)}, '
                  f'"ok": {"true" if rng.chance(15, 16) else "false"}, "tags": [{tags}], '
                  f'"path": "{_path(rng)}", "note": "{_words(rng, 0, 4)}"}}\n')
        records.append(record)
        size += len(record)
    return "".join(records).encode()[:length]


def gen_sorted_column(length, seed):
    """Increasing 64-bit little-endian keys with deltas 0 to 255."""
    rng = Rng(seed)
    value = rng.below(1 << 40)
    words = []
    for _ in range((length + 7) // 8):
        value += rng.below(256)
        words.append(value)
    return struct.pack(f"<{len(words)}Q", *words)[:length]


def gen_random_column(length, seed):
    """32-bit little-endian values below 2^20."""
    rng = Rng(seed)
    words = [rng.below(1 << 20) for _ in range((length + 3) // 4)]
    return struct.pack(f"<{len(words)}I", *words)[:length]


def gen_zeros(length, seed=0):
    return bytes(length)


def gen_random(length, seed):
    return Rng(seed).bytes(length)


CORPUS = [
    ("logs", gen_logs, 1 << 20, 11),
    ("json", gen_json, 1 << 20, 12),
    ("sorted", gen_sorted_column, 1 << 19, 13),
    ("column", gen_random_column, 1 << 19, 14),
    ("zeros", gen_zeros, 1 << 18, 15),
    ("random", gen_random, 1 << 18, 16),
    ("2to1", gen_2to1, 1 << 19, 17),
]


def corpus_parts():
    return [(name, function(length, seed)) for name, function, length, seed in CORPUS]


def corpus():
    return b"".join(data for _, data in corpus_parts())
