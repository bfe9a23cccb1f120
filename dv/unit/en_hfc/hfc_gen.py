#!/usr/bin/env python3
"""Write the plans, objects and expected output of one en_hfc test case."""
# covers: REQ-ARC-001 REQ-ARC-002 REQ-ARC-010 REQ-ARC-030 REQ-ARC-031 REQ-ARC-040 REQ-ARC-041
# covers: REQ-ARC-060 REQ-ARC-061 REQ-ARC-062
import argparse
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import arccheck, archive, block, gen  # noqa: E402

WORD = 32
HEADER = 8

# cover points, one bit each
CLASS_ONE = 0
CLASS_NONE = 1
LIMIT = 2
SOURCE_KEPT = 3
PASS_BEHIND = 4
ABORT = 5
FRAMING = 6


class Case:
    def __init__(self, seed):
        self.rnd = random.Random(seed)
        self.objects = []

    def add(self, obj, fmt, mig=None, check="1"):
        """One plan and its object; check is the arccheck mode of its output."""
        if mig is None:
            mig = self.rnd.random() < 0.4
        self.objects.append({"obj": bytes(obj), "fmt": int(fmt), "mig": int(mig),
                             "check": check if fmt else "0"})


def lz4_object(data):
    return block.compress_object(data)


def raw_block(payload):
    return block.pack_header(len(payload), True, block.crc32c(payload)) + bytes(payload)


def lz4_block(payload, crc=0):
    return block.pack_header(len(payload), False, crc) + bytes(payload)


def skewed(rnd, size, symbols=40):
    weights = [1.0 / (index + 1) for index in range(symbols)]
    return bytes(rnd.choices(range(symbols), weights, k=size))


def two_to_one(case, length):
    return lz4_object(gen.gen_2to1(length, case.rnd.getrandbits(32)))


def fibonacci_block(rnd):
    """Raw block of all 256 symbols whose tree is far deeper than 11."""
    counts = [1, 1]
    while len(counts) < 22:
        counts.append(counts[-1] + counts[-2])
    counts += [1] * (256 - len(counts))
    data = bytearray()
    symbols = list(range(256))
    rnd.shuffle(symbols)
    for symbol, count in zip(symbols, counts):
        data += bytes([symbol]) * count
    rnd.shuffle(data)
    return bytes(data)


def seven_bits(rnd, each):
    """Raw block of 128 symbols of equal count, so every code length is 7.

    With 50 of each the archive form is 504 bytes shorter and is not used, with 51 it is 520
    bytes shorter and is used.
    """
    data = bytearray(range(128)) * each
    rnd.shuffle(data)
    return bytes(data)


def no_literals(count):
    """LZ4 source form without a literal: sequences of zero literals and a final empty token."""
    return b"\x00\x01\x00" * count + b"\x00"


def unparsable(rnd, size):
    while True:
        payload = rnd.randbytes(size)
        if arccheck.classes(payload, False) is None:
            return payload


def cut(obj, rnd):
    """The object cut short inside one of its blocks, past its header."""
    blocks, _ = arccheck.split_object(obj)
    offsets = []
    offset = 0
    for header, payload in blocks:
        offsets.append((offset, len(payload)))
        offset += HEADER + len(payload)
    start, size = rnd.choice(offsets)
    return obj[:start + HEADER + rnd.randrange(1, size)] if size > 1 else obj[:start + HEADER]


# cases

def case_basic(case, args):
    for index in range(args.objects):
        if index % 3 == 2:
            length = case.rnd.randrange(1, 4096)
        else:
            length = case.rnd.randrange(40000, 140000)
        case.add(two_to_one(case, length), case.rnd.random() < 0.7)


def case_classes(case, args):
    case.add(raw_block(bytes([0x5A]) * 3000) + raw_block(skewed(case.rnd, 2000)), 1)
    case.add(lz4_block(no_literals(900)), 1, check="d")
    case.add(two_to_one(case, 70000) + raw_block(bytes([0x00]) * 1500), 1)


def case_limit(case, args):
    case.add(raw_block(fibonacci_block(case.rnd)), 1)
    case.add(two_to_one(case, 66000), 0)
    case.add(raw_block(fibonacci_block(case.rnd)[:40000]), 1)


def case_forms(case, args):
    random_raw = raw_block(case.rnd.randbytes(5000))
    case.add(random_raw + raw_block(seven_bits(case.rnd, 50)) + raw_block(seven_bits(case.rnd, 51)),
             1)
    case.add(raw_block(skewed(case.rnd, 20000)), 1)
    case.add(two_to_one(case, 2 * 65536 + 1), 1)
    case.add(two_to_one(case, 65537), 1, mig=True)
    case.add(lz4_block(unparsable(case.rnd, 3000)) + two_to_one(case, 30000), 1, check="a")
    case.add(two_to_one(case, 50000) + lz4_block(unparsable(case.rnd, 800)), 1, check="a")


def case_archived(case, args):
    coded = archive.encode_object(two_to_one(case, 90000))
    case.add(coded, 1)
    case.add(two_to_one(case, 20000) + coded, 1, mig=True)


def case_framing(case, args):
    good = two_to_one(case, 40000)
    for slen, raw, arc in ((0, False, False), (65537, False, False), (300, True, True),
                           (0x1FFFF, True, False)):
        word = slen | (1 << 31 if raw else 0) | (1 << 30 if arc else 0) | (0x1234ABCD << 32)
        bad = struct.pack("<Q", word) + case.rnd.randbytes(case.rnd.randrange(0, 3000))
        case.add(good + bad + good, 1, check="a")
    case.add(struct.pack("<Q", 0) + good, 1, check="a")


def case_abort(case, args):
    for _ in range(4):
        obj = two_to_one(case, case.rnd.randrange(70000, 200000))
        case.add(cut(obj, case.rnd), 1, check="a")
        case.add(two_to_one(case, 30000), case.rnd.random() < 0.5)
    case.add(two_to_one(case, 3000)[:5], 1, check="a")


def case_migrate(case, args):
    for index in range(args.objects):
        case.add(two_to_one(case, case.rnd.randrange(1000, 80000)), case.rnd.random() < 0.5,
                 mig=index % 3 == 1)


def case_behind(case, args):
    small = raw_block(case.rnd.randbytes(600))
    case.add(two_to_one(case, 65536) + small + two_to_one(case, 65536) + small, 1)
    case.add(two_to_one(case, 65536) + lz4_block(unparsable(case.rnd, 1000)), 1, check="a")


def case_pass(case, args):
    for _ in range(args.objects):
        case.add(two_to_one(case, case.rnd.randrange(100000, 300000)), 0)


def case_rate(case, args):
    case.add(two_to_one(case, args.blocks * 65536), 1, mig=False)


CASES = {
    "basic": case_basic,
    "classes": case_classes,
    "limit": case_limit,
    "forms": case_forms,
    "archived": case_archived,
    "framing": case_framing,
    "abort": case_abort,
    "migrate": case_migrate,
    "behind": case_behind,
    "pass": case_pass,
    "rate": case_rate,
}


# expected output and cover points

def block_spans(obj):
    """(start, end) of each whole block and of the unframed tail, in object bytes."""
    blocks, tail = arccheck.split_object(obj)
    spans = []
    offset = 0
    for header, payload in blocks:
        spans.append((offset, offset + HEADER + len(payload)))
        offset += HEADER + len(payload)
    if tail:
        spans.append((offset, len(obj)))
    return spans, bool(tail)


def class_points(header, payload):
    fields = arccheck.unpack_header(header)
    literal = arccheck.classes(payload, fields["raw"])
    streams, _, _ = arccheck.split_streams(payload, literal)
    mask = 0
    for part in (streams[:arccheck.LIT_STREAMS], streams[arccheck.LIT_STREAMS:]):
        counts = arccheck.histogram(part)
        used = sum(1 for count in counts if count)
        if used == 0:
            mask |= 1 << CLASS_NONE
        if used == 1:
            mask |= 1 << CLASS_ONE
        if arccheck.unlimited_depth(counts) > arccheck.MAX_LENGTH:
            mask |= 1 << LIMIT
    return mask


def slow_steps(payload, raw, lanes=16, hops=4):
    """Second cycles of the 16-byte classifier: one more per four sequences in a step, and two
    for a literal length run that holds a 255."""
    if raw:
        return 0
    tokens = [0] * ((len(payload) + lanes - 1) // lanes)
    runs = 0
    p = 0
    while p < len(payload):
        token = payload[p]
        tokens[p // lanes] += 1
        p += 1
        literals = token >> 4
        if literals == 15:
            if p < len(payload) and payload[p] == 255:
                runs += 1
            while p < len(payload) and payload[p] == 255:
                literals += 255
                p += 1
            literals += payload[p] if p < len(payload) else 0
            p += 1
        p += literals + 2
        if token & 15 == 15:
            while p < len(payload) and payload[p] == 255:
                p += 1
            p += 1
    return sum(max(0, (count + hops - 1) // hops - 1) for count in tokens) + 2 * runs


def expected(item):
    obj = item["obj"]
    out = archive.encode_object(obj) if item["fmt"] else obj
    coded, plain, decompress = arccheck.MODES[item["check"]]
    problems = arccheck.check_object(out, coded=coded, plain=plain, decompress=decompress)
    if problems:
        sys.exit("model output fails the second decoder: " + "; ".join(problems[:5]))
    in_spans, partial = block_spans(obj)
    out_spans, out_partial = block_spans(out)
    if len(in_spans) != len(out_spans) or partial != out_partial:
        sys.exit(f"model output has {len(out_spans)} spans for {len(in_spans)} input spans")
    blocks = []
    previous_coded = False
    for number, ((in_start, in_end), (out_start, out_end)) in enumerate(zip(in_spans, out_spans)):
        header = out[out_start:out_start + HEADER]
        tail = partial and number == len(in_spans) - 1
        coded = (not tail and item["fmt"] and arccheck.unpack_header(header)["archive"]
                 and not arccheck.unpack_header(obj[in_start:in_start + HEADER])["archive"])
        mask = 0
        if coded:
            mask |= class_points(obj[in_start:in_start + HEADER], obj[in_start + HEADER:in_end])
        elif item["fmt"] and not tail:
            fields = arccheck.unpack_header(obj[in_start:in_start + HEADER])
            if not arccheck.framing_bad(fields) and not fields["archive"]:
                mask |= 1 << SOURCE_KEPT
        if not coded and previous_coded:
            mask |= 1 << PASS_BEHIND
        if tail:
            whole = in_end - in_start >= HEADER
            framing = whole and arccheck.framing_bad(
                arccheck.unpack_header(obj[in_start:in_start + HEADER]))
            mask |= 1 << (FRAMING if framing else ABORT)
        previous_coded = coded
        slow = 0
        if coded:
            header = arccheck.unpack_header(obj[in_start:in_start + HEADER])
            slow = slow_steps(obj[in_start + HEADER:in_end], header["raw"])
        blocks.append((in_start, in_end, out_start, out_end, int(bool(coded)), mask, slow))
    return out, blocks


def words(data):
    for offset in range(0, len(data), WORD):
        chunk = data[offset:offset + WORD]
        yield f"{int.from_bytes(chunk.ljust(WORD, bytes(1)), 'little'):064x}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--objects", type=int, default=8)
    parser.add_argument("--blocks", type=int, default=8)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    case = Case(args.seed)
    CASES[args.case](case, args)
    os.makedirs(args.out, exist_ok=True)
    rnd = random.Random(args.seed + 1)
    # l comes from a generator of its own, so the other plan fields stay as they were
    local_rnd = random.Random(args.seed + 2)
    total_blocks = 0
    with open(os.path.join(args.out, "case.txt"), "w") as handle, \
            open(os.path.join(args.out, "check.txt"), "w") as modes:
        handle.write(f"{len(case.objects)}\n")
        for number, item in enumerate(case.objects):
            out, blocks = expected(item)
            plan = [number % 16, rnd.randrange(1, 17), rnd.randrange(0, 5), rnd.randrange(8),
                    rnd.randrange(4), rnd.randrange(16), rnd.randrange(4), rnd.randrange(64),
                    rnd.getrandbits(32)]
            plan.insert(3, local_rnd.randrange(plan[2] + 1))
            handle.write(" ".join(str(v) for v in plan))
            handle.write(f" {rnd.getrandbits(64):016x} {rnd.getrandbits(64):016x}"
                         f" {item['mig']} {item['fmt']} {len(item['obj'])} {len(out)}"
                         f" {len(blocks)}\n")
            for entry in blocks:
                handle.write(" ".join(str(v) for v in entry) + "\n")
            handle.write("\n".join(words(item["obj"])) + "\n")
            handle.write("\n".join(words(out)) + "\n")
            modes.write(item["check"] + "\n")
            total_blocks += len(blocks)
    print(f"{args.case}: {len(case.objects)} objects, {total_blocks} blocks")


if __name__ == "__main__":
    main()
