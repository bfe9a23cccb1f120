#!/usr/bin/env python3
"""Write the input blocks of one en_lzc test case."""
import argparse
import json
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import gen  # noqa: E402


def text_log(rnd, size):
    levels = ["INFO", "WARN", "DEBUG", "ERROR"]
    parts = ["net.tcp", "storage.pool", "auth", "sched.worker", "kv.compaction", "http.server"]
    forms = ["accepted connection from 10.{a}.{b}.{c}:{port}", "request {rid} completed in {ms} ms",
             "flushed {n} keys to segment {seg}", "user{u:04d} login ok", "cache miss for obj/{k:08x}"]
    lines = []
    total = 0
    stamp = 1700000000.0
    while total < size:
        stamp += rnd.random() * 0.05
        text = rnd.choice(forms).format(a=rnd.randrange(4), b=rnd.randrange(256), c=rnd.randrange(256),
                                        port=rnd.randrange(1024, 65535), rid="%016x" % rnd.getrandbits(64),
                                        ms=rnd.randrange(900), n=rnd.randrange(100000), seg=rnd.randrange(5000),
                                        u=rnd.randrange(300), k=rnd.getrandbits(32))
        line = "%.6f %-5s [%s] %s\n" % (stamp, rnd.choice(levels), rnd.choice(parts), text)
        lines.append(line)
        total += len(line)
    return "".join(lines).encode()[:size]


def json_records(rnd, size):
    out = []
    total = 0
    while total < size:
        line = json.dumps({"id": rnd.randrange(10 ** 9), "name": "item-%d" % rnd.randrange(5000),
                           "tags": rnd.sample(["red", "green", "blue", "large", "small", "sale"], 3),
                           "price": round(rnd.random() * 100, 2), "stock": rnd.randrange(1000)}) + "\n"
        out.append(line)
        total += len(line)
    return "".join(out).encode()[:size]


def columnar(rnd, size):
    out = bytearray()
    value = 1000
    while len(out) < size:
        value += rnd.randrange(7)
        out += struct.pack("<I", value)
    return bytes(out[:size])


def random_bytes(rnd, size):
    return bytes(rnd.getrandbits(8) for _ in range(size))


def half(rnd, size):
    out = bytearray()
    while len(out) < size:
        out += random_bytes(rnd, rnd.randrange(8, 64))
        count = rnd.randrange(8, 64)
        start = rnd.randrange(max(0, len(out) - 4000), len(out))
        for i in range(count):
            out.append(out[start + i])
    return bytes(out[:size])


def key_list(rnd, size):
    # 64 records of 256 bytes with a unique key at bytes 28-35, then a list of those keys
    keys = [rnd.getrandbits(64).to_bytes(8, "little") for _ in range(64)]
    fill = random_bytes(rnd, 256)
    out = bytearray()
    for key in keys:
        out += fill[:28] + key + fill[36:]
    out += b"".join(keys)
    while len(out) < size:
        out += keys[rnd.randrange(64)]
    return bytes(out[:size])


def two_blocks(rnd):
    # the second block repeats 4-byte strings of the first at other positions
    first = random_bytes(rnd, 65536)
    words = [first[i:i + 4] for i in range(0, 65536, 4)]
    second = bytearray()
    while len(second) < 65536:
        second += rnd.choice(words) * rnd.randrange(1, 3)
        second += random_bytes(rnd, rnd.randrange(0, 6))
    return [first, bytes(second[:65536])]


def records_288(rnd):
    record = random_bytes(rnd, 288)
    return (record * 228)[:65536]


def offset_runs(rnd):
    out = bytearray()
    while len(out) < 65536:
        out += bytes([rnd.getrandbits(8)]) * rnd.randrange(1, 300)
        out += random_bytes(rnd, rnd.randrange(0, 20))
        pattern = random_bytes(rnd, rnd.randrange(2, 9))
        out += pattern * rnd.randrange(2, 40)
    return bytes(out[:65536])


def small_alphabet(rnd, size, letters):
    return bytes(rnd.choice(letters) for _ in range(size))


def edges(rnd):
    blocks = []
    for size in range(13, 40):
        blocks.append(small_alphabet(rnd, size, b"ab"))
    for size in (14, 15, 16, 17, 18, 19, 20, 21, 24, 31, 32, 33, 63, 64, 65):
        blocks.append(bytes([rnd.getrandbits(8)]) * size)
    for size in (1000, 4096, 30000):
        blocks.append(small_alphabet(rnd, size, b"abc"))
        blocks.append(small_alphabet(rnd, size, b"abcdefgh"))
    head = random_bytes(rnd, 5000)
    blocks.append(head + head + random_bytes(rnd, 100))
    head = random_bytes(rnd, 2100)
    blocks.append(head + head[:2090] + bytes(3000) + random_bytes(rnd, 40))
    blocks.append(random_bytes(rnd, 60000) + bytes(5536))
    return blocks


def case_blocks(name, rnd):
    size = 65536
    if name == "corpus":
        return [text_log(rnd, size), json_records(rnd, size), columnar(rnd, size), bytes(size),
                random_bytes(rnd, size), half(rnd, size)]
    if name == "short":
        blocks = [random_bytes(rnd, n) for n in range(1, 14)]
        blocks += [bytes(n) for n in range(1, 40)]
        blocks += [half(rnd, rnd.randrange(14, 3000)) for _ in range(8)]
        blocks += [text_log(rnd, rnd.randrange(1, 65537)) for _ in range(3)]
        return blocks
    if name == "runs":
        return [offset_runs(rnd), bytes(size), b"\xAA" * size, bytes([7]) * 65535 + b"\x01",
                (b"ab" * 40000)[:size]]
    if name == "keylist":
        return [key_list(rnd, 64 * 256 + 64 * 8), key_list(rnd, size)]
    if name == "dr10":
        return two_blocks(rnd)
    if name == "dr11":
        return [records_288(rnd), records_288(rnd)]
    if name == "edges":
        return edges(rnd)
    if name == "random":
        return [random_bytes(rnd, size) for _ in range(6)] + [random_bytes(rnd, 3000)] + \
            [random_bytes(rnd, size)]
    if name == "rate":
        blocks = []
        for _, data in gen.corpus_parts():
            blocks += [data[start:start + size] for start in range(0, len(data), size)]
        blocks.append(small_alphabet(rnd, size, b"abcdefgh"))
        blocks.append(key_list(rnd, size))
        blocks.append(records_288(rnd))
        blocks += two_blocks(rnd)
        return blocks
    if name == "tail":
        return [random_bytes(rnd, 60000) + bytes(size - 60000), random_bytes(rnd, 65000) + bytes(536)]
    if name == "tailmix":
        # two streamed runs in one block, a streamed final run, a raw block that streams, then text
        return [random_bytes(rnd, 58000) + bytes(2000) + random_bytes(rnd, 3000) + bytes(2536),
                bytes(1000) + random_bytes(rnd, size - 1000), random_bytes(rnd, size),
                text_log(rnd, size)]
    if name == "mixed":
        makers = [text_log, json_records, columnar, random_bytes, half]
        blocks = []
        for _ in range(8):
            blocks.append(rnd.choice(makers)(rnd, rnd.choice([size, rnd.randrange(1, size + 1)])))
        return blocks
    raise SystemExit("unknown case " + name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    rnd = random.Random(options.seed)
    blocks = case_blocks(options.case, rnd)
    os.makedirs(options.out, exist_ok=True)
    with open(os.path.join(options.out, "blocks.bin"), "wb") as handle:
        for block in blocks:
            handle.write(struct.pack("<I", len(block)) + block)
    with open(os.path.join(options.out, "blocks.txt"), "w") as handle:
        handle.write("%d\n" % len(blocks))
        for block in blocks:
            handle.write("%d\n" % len(block))
            for start in range(0, len(block), 64):
                beat = block[start:start + 64]
                handle.write(beat[::-1].hex().rjust(128, "0") + "\n")


if __name__ == "__main__":
    main()
