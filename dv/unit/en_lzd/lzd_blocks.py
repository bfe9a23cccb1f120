#!/usr/bin/env python3
"""Write the blocks of one en_lzd test case with their expected output and status."""
# covers: REQ-LZD-002 REQ-LZD-003 REQ-LZD-011 REQ-LZD-017 REQ-LZD-018
import argparse
import bisect
import os
import random
import sys

import lz4.block

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from enmodel import gen, lz4fmt  # noqa: E402

OK = 0
OFFSET_ZERO = 1
OFFSET_FAR = 2
INPUT_SHORT = 3
OUTPUT_LONG = 4
OUTPUT_SHORT = 5

BLOCK = 65536
MAX_CLEN = 65535
NO_ABORT = -1


def length_bytes(value):
    out = bytearray()
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)
    return bytes(out)


class Writer:
    """Builds a payload from literal runs and matches, and the bytes it decodes to."""

    def __init__(self, rnd):
        self.rnd = rnd
        self.payload = bytearray()
        self.out = bytearray()
        self.pending = bytearray()

    def produced(self):
        return len(self.out) + len(self.pending)

    def literals(self, count, data=None):
        if data is None:
            data = self.rnd.randbytes(count)
        self.pending += data

    def token(self, literals, match):
        self.payload.append(min(literals, 15) << 4 | min(match - 4, 15))
        if literals >= 15:
            self.payload += length_bytes(literals - 15)
        self.payload += self.pending
        self.out += self.pending
        self.pending = bytearray()

    def match(self, offset, length):
        assert 1 <= offset <= len(self.out) + len(self.pending) and length >= 4
        self.token(len(self.pending), length)
        self.payload += bytes((offset & 0xFF, offset >> 8))
        if length - 4 >= 15:
            self.payload += length_bytes(length - 19)
        start = len(self.out) - offset
        for index in range(length):
            self.out.append(self.out[start + index])

    def finish(self):
        literals = len(self.pending)
        self.payload.append(min(literals, 15) << 4)
        if literals >= 15:
            self.payload += length_bytes(literals - 15)
        self.payload += self.pending
        self.out += self.pending
        self.pending = bytearray()
        return bytes(self.payload), bytes(self.out)


def classify(payload, ulen):
    """Status and output of a payload, by the checks of doc/spec/en_lzd.rst in their order."""
    status, out, _ = decode(payload, ulen)
    return status, out


def sequences(payload, ulen):
    return decode(payload, ulen)[2]


def decode(payload, ulen):
    out = bytearray()
    size = len(payload)
    index = 0
    count = 0
    while True:
        count += 1
        if index >= size:
            return INPUT_SHORT, None, count
        token = payload[index]
        index += 1
        literals = token >> 4
        if literals == 15:
            while True:
                if index >= size:
                    return INPUT_SHORT, None, count
                extra = payload[index]
                index += 1
                literals += extra
                if extra != 255:
                    break
        if len(out) + literals > ulen:
            return OUTPUT_LONG, None, count
        if index + literals > size:
            return INPUT_SHORT, None, count
        out += payload[index:index + literals]
        index += literals
        if index == size:
            return (OK, bytes(out), count) if len(out) == ulen else (OUTPUT_SHORT, None, count)
        if index + 2 > size:
            return INPUT_SHORT, None, count
        offset = payload[index] | payload[index + 1] << 8
        index += 2
        match = token & 15
        if match == 15:
            while True:
                if index >= size:
                    return INPUT_SHORT, None, count
                extra = payload[index]
                index += 1
                match += extra
                if extra != 255:
                    break
        match += 4
        if offset == 0:
            return OFFSET_ZERO, None, count
        if offset > len(out):
            return OFFSET_FAR, None, count
        if len(out) + match > ulen:
            return OUTPUT_LONG, None, count
        start = len(out) - offset
        for step in range(match):
            out.append(out[start + step])


def library_block(data):
    # an incompressible block is cut until its payload fits in the largest clen
    payload = lz4.block.compress(data, store_size=False)
    while len(payload) > MAX_CLEN:
        data = data[:len(data) - (len(payload) - MAX_CLEN)]
        payload = lz4.block.compress(data, store_size=False)
    return good(payload, data)


def good(payload, data):
    assert len(payload) <= MAX_CLEN, len(payload)
    assert lz4.block.decompress(payload, uncompressed_size=len(data)) == data
    assert classify(payload, len(data)) == (OK, data)
    return dict(payload=payload, ulen=len(data), err=OK, data=data, abort=NO_ABORT)


def relaxed(payload, data):
    # valid for en_lzd but outside the end-of-block rules that the lz4 library enforces
    assert lz4fmt.decode(payload) == data
    assert classify(payload, len(data)) == (OK, data)
    return dict(payload=payload, ulen=len(data), err=OK, data=data, abort=NO_ABORT)


def bad(payload, ulen, err):
    status, _ = classify(payload, ulen)
    assert status == err, (status, err)
    assert 1 <= len(payload) <= MAX_CLEN and 1 <= ulen <= BLOCK
    return dict(payload=bytes(payload), ulen=ulen, err=err, data=None, abort=NO_ABORT)


def two_to_one(count, seed):
    data = gen.gen_2to1(count * BLOCK, seed)
    return [data[i:i + BLOCK] for i in range(0, len(data), BLOCK)]


# cases

def case_corpus(rnd):
    blocks = []
    for _, data in gen.corpus_parts():
        count = len(data) // BLOCK
        for number in sorted({0, count // 2, count - 1}):
            blocks.append(library_block(data[number * BLOCK:(number + 1) * BLOCK]))
    return blocks


def case_sizes(rnd):
    blocks = []
    sample = gen.gen_logs(BLOCK, 3)
    for size in list(range(1, 41)) + [63, 64, 65, 95, 96, 97, 4095, 4096, 4097, 65535, 65536]:
        blocks.append(library_block(sample[:size]))
    for size in (1, 15, 16, 17, 32, 33, 1000, 65535, 65536):
        blocks.append(library_block(bytes(size)))
    for size in (1, 15, 16, 17, 31, 1000, 30000):
        blocks.append(library_block(rnd.randbytes(size)))
    for block in two_to_one(2, 5):
        blocks.append(library_block(block))
        blocks.append(library_block(block[:rnd.randrange(1, BLOCK)]))
    return blocks


def case_lengths(rnd):
    blocks = []

    # literal-only blocks
    for size in (14, 15, 16, 17, 269, 270, 271, 524, 525, 526, 65278):
        data = rnd.randbytes(size)
        payload = bytes([min(size, 15) << 4]) + (length_bytes(size - 15) if size >= 15 else b"") + data
        blocks.append(good(payload, data))

    # literal runs before matches
    writer = Writer(rnd)
    for size in (15, 270, 14, 16, 269, 271, 525, 1000, 3000):
        writer.literals(size)
        offset = min(rnd.choice([1, 3, 16, 17, size]), writer.produced())
        writer.match(offset, rnd.choice([4, 18, 19, 270]))
    writer.literals(16)
    blocks.append(good(*writer.finish()))

    # match lengths at several offsets
    for offset in (1, 2, 3, 7, 15, 16, 17, 31, 32, 33, 100, 4000):
        writer = Writer(rnd)
        writer.literals(max(offset, 20))
        for length in (4, 18, 19, 20, 33, 34, 270, 273, 274, 275, 529, 530, 1000):
            writer.match(offset, length)
            writer.literals(rnd.randrange(0, 3))
        writer.literals(16)
        blocks.append(good(*writer.finish()))

    # longest match in a block, with the final literals the library needs
    for offset in (1, 2, 5, 16, 33):
        writer = Writer(rnd)
        writer.literals(offset)
        writer.match(offset, BLOCK - offset - 12)
        writer.literals(12)
        blocks.append(good(*writer.finish()))

    # end-of-block rules broken, which en_lzd does not check
    writer = Writer(rnd)
    writer.literals(1)
    writer.match(1, BLOCK - 1)
    blocks.append(relaxed(*writer.finish()))
    for tail in (0, 1, 4, 11):
        writer = Writer(rnd)
        writer.literals(40)
        writer.match(rnd.randrange(1, 41), 30)
        writer.match(rnd.randrange(1, 41), 4)
        writer.literals(tail)
        blocks.append(relaxed(*writer.finish()))
    for size in range(1, 13):
        data = rnd.randbytes(size)
        blocks.append(relaxed(bytes([size << 4]) + data, data))
    return blocks


def case_offsets(rnd):
    # every offset 1 to 64 at every output lane alignment, match lengths 4 to 40
    combos = [(offset, lane, length) for offset in range(1, 65) for lane in range(16)
              for length in range(4, 41)]
    rnd.shuffle(combos)
    blocks = []
    writer = None
    for offset, lane, length in combos:
        if writer is None:
            writer = Writer(rnd)
            writer.literals(64)
        literals = (lane - writer.produced()) % 16 + 16 * rnd.randrange(2)
        writer.literals(literals)
        writer.match(offset, length)
        if writer.produced() > BLOCK - 200:
            writer.literals(16)
            blocks.append(good(*writer.finish()))
            writer = None
    if writer is not None:
        writer.literals(16)
        blocks.append(good(*writer.finish()))
    return blocks


def short_block(rnd, size, near, longer=8):
    # runs of minimum-length sequences: 0 or 1 literal and a 4-byte match
    writer = Writer(rnd)
    writer.literals(64)
    while writer.produced() < size - 40:
        writer.literals(rnd.choice([0, 0, 1]))
        pick = rnd.randrange(100)
        if pick < near:
            offset = rnd.randrange(1, 9)
        elif pick < near + 20:
            offset = rnd.randrange(9, 65)
        else:
            offset = rnd.randrange(1, writer.produced() + 1)
        length = 4 if longer == 0 or rnd.randrange(longer) else rnd.randrange(5, 9)
        writer.match(min(offset, writer.produced()), length)
    writer.literals(16)
    return good(*writer.finish())


def case_short(rnd):
    blocks = [short_block(rnd, BLOCK, near) for near in (60, 30, 0)]
    blocks += [short_block(rnd, rnd.randrange(200, 4000), 50) for _ in range(6)]

    # each match reads the bytes the one before it wrote
    writer = Writer(rnd)
    writer.literals(8)
    while writer.produced() < 20000:
        writer.literals(rnd.randrange(2))
        writer.match(rnd.choice([4, 5, 6, 7, 8]), 4)
    writer.literals(16)
    blocks.append(good(*writer.finish()))
    return blocks


def case_pairs(rnd):
    blocks = [short_block(rnd, BLOCK, near, longer=0) for near in (60, 30, 0)]
    writer = Writer(rnd)
    writer.literals(8)
    while writer.produced() < BLOCK - 40:
        writer.literals(rnd.randrange(2))
        writer.match(rnd.choice([4, 5, 6, 7, 8]), 4)
    writer.literals(16)
    blocks.append(good(*writer.finish()))
    return blocks


def case_far(rnd):
    # offsets on and beside multiples of a history row and of a macro period, up to the largest
    steps = [32 * k + d for k in range(1, 17) for d in (-1, 0, 1)]
    steps += [256 * k + d for k in (2, 4, 8, 16, 32, 64, 128, 255) for d in (-1, 0, 1)]
    steps += [8191, 8192, 8193, 16384, 32768, 65535]
    blocks = []
    for _ in range(6):
        writer = Writer(rnd)
        writer.literals(rnd.randrange(1, 200))
        while writer.produced() < BLOCK - 400:
            writer.literals(rnd.randrange(0, 20))
            offset = rnd.choice(steps)
            if offset > writer.produced():
                offset = writer.produced() - rnd.randrange(min(64, writer.produced()))
            writer.match(offset, rnd.choice([4, 5, 15, 16, 17, 31, 32, 33, 64, rnd.randrange(4, 300)]))
        writer.literals(BLOCK - writer.produced() if rnd.randrange(2) else 16)
        blocks.append(good(*writer.finish()))

    # the largest offsets a 64 KiB block can hold, with and without the library's end rules
    for offset, tail in ((BLOCK - 12, 8), (BLOCK - 4, 0)):
        writer = Writer(rnd)
        writer.literals(300)
        while writer.produced() < offset - 300:
            writer.literals(rnd.randrange(0, 8))
            writer.match(rnd.randrange(1, writer.produced() + 1), rnd.randrange(4, 200))
        writer.literals(offset - writer.produced())
        writer.match(offset, 4)
        writer.literals(tail)
        blocks.append((relaxed if tail == 0 else good)(*writer.finish()))
    return blocks


def case_span(rnd):
    # each match takes the largest offset not yet used that reaches the output start
    free = list(range(1, BLOCK - 3))
    blocks = []
    for _ in range(10):
        writer = Writer(rnd)
        writer.literals(rnd.randrange(1, 64))
        while writer.produced() < BLOCK - 17 and free:
            writer.literals(rnd.randrange(2))
            place = bisect.bisect_right(free, writer.produced()) - 1
            if place < 0:
                offset = rnd.randrange(1, writer.produced() + 1)
            else:
                offset = free.pop(place)
            writer.match(offset, 4)
        writer.literals(BLOCK - writer.produced())
        blocks.append(good(*writer.finish()))
    print("offsets 1 to %d used, %d above left out" % (free[0] - 1 if free else BLOCK - 4, len(free)))
    return blocks


def filler(rnd):
    # a good block behind every malformed one
    choice = rnd.randrange(3)
    if choice == 0:
        return library_block(gen.gen_2to1(rnd.randrange(1, 9000), rnd.randrange(1000)))
    if choice == 1:
        return short_block(rnd, rnd.randrange(100, 3000), 50)
    return library_block(gen.gen_logs(rnd.randrange(1, 3000), rnd.randrange(1000)))


def prefix(rnd, size):
    writer = Writer(rnd)
    if size:
        writer.literals(20)
        while writer.produced() < size:
            writer.literals(rnd.randrange(0, 12))
            writer.match(rnd.randrange(1, writer.produced() + 1), rnd.randrange(4, 60))
    return writer


def malformed(rnd):
    cases = []
    for size in (0, 300, 40000):
        # offset zero
        writer = prefix(rnd, size)
        writer.literals(3)
        writer.match(1, 10)
        payload = bytearray(writer.payload)
        payload[-2:] = b"\x00\x00"
        cases.append(bad(payload + b"\x50" + rnd.randbytes(5), writer.produced() + 5, OFFSET_ZERO))

        # offset one before the output start, and far before it
        writer = prefix(rnd, size)
        writer.literals(3)
        o = writer.produced()
        writer.token(3, 8)
        for offset in (o + 1, 65535):
            payload = writer.payload + bytes((offset & 0xFF, offset >> 8)) + b"\x50" + rnd.randbytes(5)
            cases.append(bad(payload, o + 13, OFFSET_FAR))

        # literal length past the payload end, plain and with length bytes
        writer = prefix(rnd, size)
        base = bytes(writer.payload)
        o = writer.produced()
        cases.append(bad(base + b"\xa0" + rnd.randbytes(5), o + 10, INPUT_SHORT))
        cases.append(bad(base + b"\xf0\xff\x0a" + rnd.randbytes(200), o + 300, INPUT_SHORT))

        # payload cut in a literal length byte, an offset and a match length byte
        cases.append(bad(base + b"\xf0", o + 100, INPUT_SHORT))
        cases.append(bad(base + b"\xf0\xff", o + 400, INPUT_SHORT))
        cases.append(bad(base + b"\x24" + rnd.randbytes(2) + b"\x01", o + 100, INPUT_SHORT))
        cases.append(bad(base + b"\x2f" + rnd.randbytes(2) + b"\x01\x00", o + 100, INPUT_SHORT))
        cases.append(bad(base + b"\x2f" + rnd.randbytes(2) + b"\x01\x00\xff", o + 400, INPUT_SHORT))

        # token cut, after a complete match
        if size:
            cases.append(bad(base, o + 1, INPUT_SHORT))
            cases.append(bad(base, o, INPUT_SHORT))

        # match past ulen, by one byte and by far
        writer = prefix(rnd, size)
        writer.literals(2)
        writer.match(1, 40)
        payload = writer.payload + b"\x50" + rnd.randbytes(5)
        cases.append(bad(payload, writer.produced() - 1, OUTPUT_LONG))
        cases.append(bad(payload, writer.produced() - 36, OUTPUT_LONG))

        # literal run past ulen with the literals present
        writer = prefix(rnd, size)
        writer.literals(30)
        o = writer.produced()
        payload, _ = writer.finish()
        cases.append(bad(payload, o - 1, OUTPUT_LONG))
        if size:
            writer = prefix(rnd, size)
            o = writer.produced()
            cases.append(bad(writer.payload + b"\x10" + rnd.randbytes(1), o, OUTPUT_LONG))

        # literal run complete at ulen with an offset behind it
        writer = prefix(rnd, size)
        writer.literals(6)
        o = writer.produced()
        writer.match(1, 4)
        cases.append(bad(writer.payload + b"\x00", o, OUTPUT_LONG))

        # output short of ulen
        writer = prefix(rnd, size)
        writer.literals(9)
        o = writer.produced()
        payload, _ = writer.finish()
        cases.append(bad(payload, o + 1, OUTPUT_SHORT))
        cases.append(bad(payload, BLOCK, OUTPUT_SHORT))

    # faults right behind minimum-length sequences, where a pair would be taken
    for literals in (0, 1):
        for run in (1, 2, 3, 8):
            writer = Writer(rnd)
            writer.literals(16)
            for _ in range(run):
                writer.literals(rnd.randrange(2))
                writer.match(rnd.randrange(1, 9), 4)
            writer.literals(literals)
            o = writer.produced()
            writer.token(literals, 4)
            base = bytes(writer.payload)
            tail = b"\x50" + rnd.randbytes(5)
            cases.append(bad(base + b"\x00\x00" + tail, o + 9, OFFSET_ZERO))
            cases.append(bad(base + bytes(((o + 1) & 0xFF, (o + 1) >> 8)) + tail, o + 9, OFFSET_FAR))
            cases.append(bad(base + b"\x01\x00" + tail, o + 3, OUTPUT_LONG))
            cases.append(bad(base + b"\x01", o + 9, INPUT_SHORT))
            cases.append(bad(base + b"\x01\x00", o + 9, INPUT_SHORT))
            cases.append(bad(base[:-literals - 1] if literals else base[:-1], o + 9, INPUT_SHORT))
            if literals:
                cases.append(bad(base[:-1], o + 9, INPUT_SHORT))
                cases.append(bad(base, o - 1, OUTPUT_LONG))
            cases.append(bad(base + b"\x01\x00\x10", o + 9, INPUT_SHORT))

    # one-byte payloads
    cases.append(bad(b"\x00", 1, OUTPUT_SHORT))
    cases.append(bad(b"\xf0", 1, INPUT_SHORT))
    cases.append(bad(b"\x40", 4, INPUT_SHORT))
    cases.append(bad(b"\x10", 1, INPUT_SHORT))

    # length fields that overflow 17 bits
    cases.append(bad(b"\xf0" + b"\xff" * 600 + b"\x05" + rnd.randbytes(100), BLOCK, OUTPUT_LONG))
    cases.append(bad(b"\x4f" + rnd.randbytes(4) + b"\x01\x00" + b"\xff" * 600 + b"\x05" + b"\x50"
                     + rnd.randbytes(5), BLOCK, OUTPUT_LONG))

    # a 65,535-byte literal length cut by the payload end
    payload = b"\xf0" + length_bytes(65535 - 15)
    cases.append(bad(payload + rnd.randbytes(MAX_CLEN - len(payload)), BLOCK, INPUT_SHORT))

    # offset exactly at the output start is good
    writer = Writer(rnd)
    writer.literals(37)
    writer.match(37, 50)
    writer.literals(16)
    cases.append(good(*writer.finish()))
    return cases


def case_errors(rnd):
    blocks = []
    cases = malformed(rnd)
    for case in cases:
        blocks.append(case)
        blocks.append(filler(rnd))

    # malformed blocks back to back
    for case in rnd.sample(cases, 12):
        blocks.append(case)
    blocks.append(filler(rnd))
    return blocks


def corrupt(rnd, block):
    payload = bytearray(block["payload"])
    ulen = block["ulen"]
    kind = rnd.randrange(4)
    if kind == 0:
        for _ in range(rnd.randrange(1, 4)):
            payload[rnd.randrange(len(payload))] = rnd.randrange(256)
    elif kind == 1:
        payload = payload[:rnd.randrange(1, len(payload))]
    elif kind == 2:
        ulen = max(1, min(BLOCK, ulen + rnd.randrange(-40, 41)))
    else:
        payload[rnd.randrange(len(payload))] ^= 1 << rnd.randrange(8)
    status, data = classify(payload, ulen)
    if status == OK:
        assert lz4fmt.decode(payload) == data
    return dict(payload=bytes(payload), ulen=ulen, err=status, data=data, abort=NO_ABORT)


def case_fuzz(rnd):
    blocks = []
    for _ in range(400):
        base = filler(rnd)
        blocks.append(corrupt(rnd, base))
        if rnd.randrange(2):
            blocks.append(filler(rnd))
    return blocks


def case_hold(rnd):
    blocks = [library_block(block) for block in two_to_one(2, 9)]
    blocks.append(library_block(gen.gen_logs(BLOCK, 21)))
    blocks.append(library_block(bytes(BLOCK)))
    blocks.append(short_block(rnd, BLOCK, 50))
    return blocks


def case_reset(rnd):
    blocks = []
    for abort in (0, 1, 2, 5, 40, 700, 1500, 2800):
        block = library_block(two_to_one(1, 30 + abort)[0])
        block["abort"] = abort
        blocks += [block, filler(rnd)]
    writer = prefix(rnd, 30000)
    base = bytes(writer.payload)
    block = bad(base + b"\x00\x00\x00", writer.produced() + 20, OFFSET_ZERO)
    block["abort"] = 100
    blocks += [block, filler(rnd)]

    # resets at random points, always before the block can have ended
    for case in rnd.sample(malformed(rnd), 10) + [filler(rnd) for _ in range(20)]:
        words = len(case["payload"]) // 32
        if case["err"] == OK:
            words = max(words, case["ulen"] // 32)
        if words >= 4:
            case["abort"] = rnd.randrange(0, words - 2)
        blocks += [case, filler(rnd)]
    return blocks


def case_rate(rnd):
    return [library_block(block) for seed in (1, 2) for block in two_to_one(4, seed)]


CASES = dict(corpus=case_corpus, sizes=case_sizes, lengths=case_lengths, offsets=case_offsets,
             short=case_short, pairs=case_pairs, far=case_far, span=case_span, errors=case_errors, fuzz=case_fuzz, hold=case_hold, reset=case_reset,
             rate=case_rate)


def word_lines(data, rnd):
    lines = []
    for start in range(0, len(data), 32):
        word = data[start:start + 32]
        word += rnd.randbytes(32 - len(word))
        lines.append(word[::-1].hex())
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    rnd = random.Random(options.seed)
    blocks = CASES[options.case](rnd)
    os.makedirs(options.out, exist_ok=True)
    lines = ["%d" % len(blocks)]
    for block in blocks:
        lines.append("%d %d %d %d %d" % (len(block["payload"]), block["ulen"], block["err"],
                                         block["abort"], sequences(block["payload"], block["ulen"])))
        lines += word_lines(block["payload"], rnd)
        if block["err"] == OK:
            lines += word_lines(block["data"], rnd)
    with open(os.path.join(options.out, "blocks.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    counts = {}
    for block in blocks:
        counts[block["err"]] = counts.get(block["err"], 0) + 1
    print("%s: %d blocks, status counts %s" % (options.case, len(blocks), sorted(counts.items())))


if __name__ == "__main__":
    main()
