#!/usr/bin/env python3
"""Write the objects and expected output of one en_hfd test case."""
# covers: REQ-ARC-050 REQ-ARC-051 REQ-ARC-052 REQ-ARC-053 REQ-ARC-060 REQ-ARC-061 REQ-ARC-062
import argparse
import os
import random
import struct
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "en_hfc"))
import crc32c  # noqa: E402
import lz4.block  # noqa: E402
from enmodel import arccheck, archive  # noqa: E402
import hfc_gen  # noqa: E402

WORD = 32
HEADER = 8
DESCRIPTOR = arccheck.DESCRIPTOR
LIT = arccheck.LIT_STREAMS
STREAMS = arccheck.STREAMS

# cover points after the ten rejection kinds
PASS_BEHIND = 11
ABORT = 12
FRAMING = 13
UNDECODED = 14


# archive blocks from symbol lists, so that each field can be set apart

class Form:
    """Descriptor fields and the two symbol lists of one archive block."""

    def __init__(self, source, raw):
        literal = arccheck.classes(source, raw)
        if literal is None:
            raise ValueError("source form does not parse")
        self.n = len(source)
        self.crc = crc32c.crc32c(source)
        self.literals = bytearray(b for b, is_lit in zip(source, literal) if is_lit)
        self.sequence = bytearray(b for b, is_lit in zip(source, literal) if not is_lit)
        self.form = 1 if raw else 0
        self.zero = 0
        self.lit_total = None
        self.seq_total = None
        self.lit_lengths = None
        self.seq_lengths = None

    def streams(self):
        streams = [bytearray() for _ in range(STREAMS)]
        for index, byte in enumerate(self.literals):
            streams[index % LIT].append(byte)
        for index, byte in enumerate(self.sequence):
            streams[LIT + index % arccheck.SEQ_STREAMS].append(byte)
        return streams

    def codes(self):
        streams = self.streams()
        lit = arccheck.construct_lengths(arccheck.histogram(streams[:LIT]))
        seq = arccheck.construct_lengths(arccheck.histogram(streams[LIT:]))
        return (self.lit_lengths or lit), (self.seq_lengths or seq)

    def payload(self):
        """Descriptor and streams; the streams of symbols without a codeword are cut there."""
        lit_lengths, seq_lengths = self.codes()
        data = []
        for index, stream in enumerate(self.streams()):
            codes = arccheck.canonical_codes(lit_lengths if index < LIT else seq_lengths)
            value = 0
            bits = 0
            for byte in stream:
                if byte not in codes or codes[byte][1] > arccheck.MAX_LENGTH:
                    break
                code, length = codes[byte]
                value = value << length | (code & ((1 << length) - 1))
                bits += length
            pad = -bits % 8
            data.append((value << pad).to_bytes((bits + pad) // 8, "big"))
        d = bytearray(DESCRIPTOR)
        d[0] = self.form
        d[1:4] = self.n.to_bytes(3, "little")
        d[4:8] = self.crc.to_bytes(4, "little")
        lit_total = len(self.literals) if self.lit_total is None else self.lit_total
        seq_total = len(self.sequence) if self.seq_total is None else self.seq_total
        d[8:11] = lit_total.to_bytes(3, "little")
        d[11:14] = seq_total.to_bytes(3, "little")
        d[14:16] = self.zero.to_bytes(2, "little")
        for index in range(STREAMS):
            d[16 + 2 * index:18 + 2 * index] = len(data[index]).to_bytes(2, "little")
        for index in range(128):
            d[40 + index] = lit_lengths[2 * index] & 15 | (lit_lengths[2 * index + 1] & 15) << 4
            d[168 + index] = seq_lengths[2 * index] & 15 | (seq_lengths[2 * index + 1] & 15) << 4
        return bytes(d), data


def assemble(descriptor, data, crc=0x600DF00D):
    payload = descriptor + b"".join(data)
    return arccheck.pack_header(len(payload), False, crc, archive=True) + payload


def set_slens(descriptor, data):
    d = bytearray(descriptor)
    for index in range(STREAMS):
        d[16 + 2 * index:18 + 2 * index] = len(data[index]).to_bytes(2, "little")
    return bytes(d)


def skewed_source(rnd, size, symbols, raw):
    data = hfc_gen.skewed(rnd, size, symbols)
    if raw:
        return data
    payload = lz4.block.compress(data, store_size=False)
    return payload


def good_block(rnd, size=3000, symbols=12, raw=False):
    source = skewed_source(rnd, size, symbols, raw)
    return Form(source, raw)


# one block for each kind, with that kind alone holding

def trailing_offset(form, rnd):
    """Two offset bytes after the last literals, so the parse ends at step 4.

    Every rebuilt byte is still in its place and the CRC32C is that of those bytes, so only the
    parse fails, whatever order a decoder rebuilds in.
    """
    extra = bytes([rnd.randrange(1, 256), 0])
    form.sequence += extra
    form.n += 2
    return extra


def crafted(rnd):
    blocks = []

    def add(kind, text, form=None, descriptor=None, data=None):
        if descriptor is None:
            descriptor, data = form.payload()
        blocks.append((kind, text, assemble(descriptor, data)))

    form = good_block(rnd)
    form.zero = 0x0100
    add(1, "byte 15 set", form)
    form = good_block(rnd, raw=True)
    form.form = 0x81
    add(1, "form bit 7 set", form)

    form = good_block(rnd)
    form.lit_total = len(form.literals) + 1
    add(2, "L_total + S_total over n", form)
    form = good_block(rnd)
    form.form = 1
    add(2, "raw form with sequence bytes", form)

    form = good_block(rnd)
    lit = list(form.codes()[0])
    spare = lit.index(0)
    lit[spare] = 12
    form.lit_lengths = lit
    add(3, "length 12 on an unused literal", form)
    form = good_block(rnd, raw=True)
    seq = [0] * 256
    seq[7] = 1
    form.seq_lengths = seq
    add(3, "length in a class of total 0", form)

    form = good_block(rnd)
    lit = list(form.codes()[0])
    longest = max(range(256), key=lambda s: lit[s])
    lit[longest] -= 1
    form.lit_lengths = lit
    add(4, "literal code over-subscribed", form)

    form = good_block(rnd)
    lit = list(form.codes()[0])
    shortest = min((s for s in range(256) if lit[s]), key=lambda s: lit[s])
    lit[shortest] += 1
    form.lit_lengths = lit
    add(5, "literal code incomplete", form)
    form = Form(bytes([0x41]) * 2000, True)
    lit = [0] * 256
    lit[0x41] = 2
    form.lit_lengths = lit
    add(5, "one symbol of length 2", form)

    form = good_block(rnd)
    descriptor, data = form.payload()
    longer = assemble(descriptor, data + [b"\x00"])
    blocks.append((6, "stored length one over the streams", longer))
    form = Form(hfc_gen.seven_bits(rnd, 50), True)
    add(6, "archive form only 504 bytes shorter", form)

    form = good_block(rnd)
    descriptor, data = form.payload()
    data[3] = data[3][:-1]
    add(7, "stream 3 one byte short", descriptor=set_slens(descriptor, data), data=data)
    form = Form(bytes([0x41]) * 2000, True)
    descriptor, data = form.payload()
    data[5] = data[5][:-1] + b"\x80"
    add(7, "bit 1 in a one-symbol stream", descriptor=descriptor, data=data)

    form = good_block(rnd)
    descriptor, data = form.payload()
    data[9] = data[9] + b"\x00"
    add(8, "a zero byte after stream 9", descriptor=set_slens(descriptor, data), data=data)
    form = good_block(rnd)
    descriptor, data = form.payload()
    padded = [i for i in range(STREAMS) if data[i] and padding(form, i)]
    if padded:
        index = padded[0]
        data[index] = data[index][:-1] + bytes([data[index][-1] | 1])
        add(8, f"padding bit of stream {index} set", descriptor=descriptor, data=data)

    source = skewed_source(rnd, 3000, 12, False)
    form = Form(source, False)
    form.crc = crc32c.crc32c(source + trailing_offset(form, rnd))
    add(9, "offset bytes after the last literals", form)

    form = good_block(rnd)
    form.crc ^= 1
    add(10, "descriptor CRC32C off by one bit", form)
    form = good_block(rnd, raw=True)
    form.crc ^= 0x80000000
    add(10, "raw form CRC32C off", form)
    return blocks


def padding(form, index):
    lit, seq = form.codes()
    lengths = lit if index < LIT else seq
    return arccheck.stream_bits(form.streams()[index], lengths) % 8


# random payloads

def fuzz_block(rnd):
    choice = rnd.random()
    size = rnd.choice([1200, 2000, 3000]) if rnd.random() < 0.97 else rnd.randrange(20000, 60000)
    form = good_block(rnd, size, rnd.randrange(2, 40), rnd.random() < 0.3)
    descriptor, data = form.payload()
    if choice < 0.25:
        # valid descriptor, random streams of random lengths
        data = [rnd.randbytes(rnd.randrange(0, len(s) + 3)) for s in data]
        return assemble(set_slens(descriptor, data), data)
    if choice < 0.45:
        body = bytearray(descriptor + b"".join(data))
        for _ in range(rnd.randrange(1, 4)):
            body[rnd.randrange(len(body))] ^= 1 << rnd.randrange(8)
        return arccheck.pack_header(len(body), False, 0, archive=True) + bytes(body)
    if choice < 0.65:
        d = bytearray(descriptor)
        for _ in range(rnd.randrange(1, 6)):
            d[rnd.randrange(16, DESCRIPTOR)] = rnd.randrange(256)
        return assemble(bytes(d), data)
    if choice < 0.75:
        slen = rnd.randrange(DESCRIPTOR, DESCRIPTOR + 3000)
        body = descriptor + rnd.randbytes(slen - DESCRIPTOR)
        return arccheck.pack_header(slen, False, 0, archive=True) + body
    if choice < 0.82:
        slen = rnd.randrange(1, DESCRIPTOR)
        return arccheck.pack_header(slen, False, 0, archive=True) + rnd.randbytes(slen)
    if choice < 0.9:
        slen = rnd.randrange(1, 2000)
        return arccheck.pack_header(slen, False, 0, archive=True) + rnd.randbytes(slen)
    return assemble(descriptor, data)


# cases

class Case:
    def __init__(self, seed):
        self.rnd = random.Random(seed)
        self.objects = []
        self.notes = []

    def add(self, obj, decode=True):
        self.objects.append((bytes(obj), int(decode)))


def case_roundtrip(case, args):
    source = hfc_gen.Case(args.seed)
    for name in ("basic", "classes", "limit", "forms", "archived", "framing", "abort", "behind"):
        hfc_gen.CASES[name](source, args)
    for item in source.objects:
        case.add(archive.encode_object(item["obj"]))


def case_reject(case, args):
    good = archive.encode_object(hfc_gen.two_to_one(hfc_gen.Case(args.seed), 30000))
    for kind, text, obj in crafted(case.rnd):
        case.notes.append(f"object {len(case.objects)} block 1: kind {kind}, {text}")
        case.add(good + obj + good)


def case_fuzz(case, args):
    blocks = [fuzz_block(case.rnd) for _ in range(args.payloads)]
    for start in range(0, len(blocks), 20):
        case.add(b"".join(blocks[start:start + 20]))


def case_mixed(case, args):
    source = hfc_gen.Case(args.seed)
    arc = archive.encode_object(hfc_gen.two_to_one(source, 70000))
    plain = hfc_gen.two_to_one(source, 50000)
    raw = hfc_gen.raw_block(case.rnd.randbytes(700))
    case.add(arc, decode=False)
    case.add(arc + plain + raw, decode=True)
    case.add(plain, decode=True)
    case.add(arc + raw + arc, decode=False)
    case.add(raw + arc + raw + raw, decode=True)


def case_framing(case, args):
    arc = archive.encode_object(hfc_gen.two_to_one(hfc_gen.Case(args.seed), 40000))
    for slen, raw, flag in ((0, False, False), (65537, False, False), (300, True, True),
                            (0x1FFFF, False, True)):
        word = slen | (1 << 31 if raw else 0) | (1 << 30 if flag else 0) | (0x0BADBEEF << 32)
        bad = struct.pack("<Q", word) + case.rnd.randbytes(case.rnd.randrange(0, 2000))
        case.add(arc + bad + arc)
    case.add(struct.pack("<Q", 1 << 30) + arc)


def case_abort(case, args):
    source = hfc_gen.Case(args.seed)
    for _ in range(4):
        arc = archive.encode_object(hfc_gen.two_to_one(source, case.rnd.randrange(70000, 140000)))
        case.add(hfc_gen.cut(arc, case.rnd))
        case.add(archive.encode_object(hfc_gen.two_to_one(source, 20000)))
    case.add(arc[:3])


def case_rate(case, args):
    source = hfc_gen.Case(args.seed)
    case.add(archive.encode_object(hfc_gen.two_to_one(source, args.blocks * 65536)))


CASES = {
    "roundtrip": case_roundtrip,
    "reject": case_reject,
    "fuzz": case_fuzz,
    "mixed": case_mixed,
    "framing": case_framing,
    "abort": case_abort,
    "rate": case_rate,
}


# expected output

differences = []


def block_kinds(header, payload):
    """Expected (out, kind mask, early) of an archive block, checked against the second decoder."""
    out, bad, kinds = archive.decode_block(header, payload)
    kinds = sorted(set(kinds or ()))
    if bool(bad) != bool(kinds):
        sys.exit(f"model marks a block bad={bad} with kinds {kinds}")
    early = bool(kinds) and kinds[0] <= 6
    mask = 1 << kinds[0] if early else sum(1 << k for k in kinds)
    second, second_kinds, exact = arccheck.decode_block(header, payload)
    if early:
        agree = second_kinds == {kinds[0]} and out == header + payload
    elif kinds:
        agree = (second_kinds and min(second_kinds) >= 7 and second_kinds <= set(kinds)
                 and out[:HEADER] == second[:HEADER] and len(out) == len(second))
        agree = agree or (not exact and arccheck.SHORT in kinds)
    else:
        agree = not second_kinds and out == second
    if not agree:
        differences.append(f"model kinds {kinds}, second decoder kinds {sorted(second_kinds)}, "
                           f"header {bytes(header).hex()}, "
                           f"descriptor {bytes(payload[:DESCRIPTOR]).hex()}")
    return out, mask, early


def expected(obj, decode):
    blocks, tail = arccheck.split_object(obj)
    out = bytearray()
    rows = []
    offset = 0
    previous_archive = False
    for header, payload in blocks:
        fields = arccheck.unpack_header(header)
        start = offset
        offset += HEADER + len(payload)
        out_start = len(out)
        mask = 0
        early = 0
        bad = 0
        check = 1
        points = 0
        is_archive = decode and fields["archive"] and not fields["raw"]
        if is_archive:
            data, mask, early = block_kinds(header, payload)
            bad = int(bool(mask))
            check = int(not bad or early)
            out += data
        else:
            out += header + payload
            if decode and previous_archive:
                points |= 1 << PASS_BEHIND
        if not decode:
            points |= 1 << UNDECODED
        previous_archive = is_archive
        rows.append([start, offset, out_start, len(out), bad, mask, int(is_archive), check, points])
    if tail:
        points = 1 << UNDECODED if not decode else 0
        framing = len(tail) >= HEADER and arccheck.framing_bad(arccheck.unpack_header(tail))
        points |= 1 << (FRAMING if framing else ABORT)
        rows.append([offset, len(obj), len(out), len(out) + len(tail), 0, 0, 0, 1, points])
        out += tail
    if decode:
        model_out = archive.decode_object(obj)[0]
        if bytes(model_out) != bytes(out):
            sys.exit("model decode_object differs from its blocks decoded one by one")
    return bytes(out), rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--objects", type=int, default=6)
    parser.add_argument("--blocks", type=int, default=8)
    parser.add_argument("--payloads", type=int, default=1000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    case = Case(args.seed)
    CASES[args.case](case, args)
    os.makedirs(args.out, exist_ok=True)
    rnd = random.Random(args.seed + 1)
    total = 0
    with open(os.path.join(args.out, "case.txt"), "w") as handle:
        handle.write(f"{len(case.objects)}\n")
        for obj, decode in case.objects:
            out, rows = expected(obj, decode)
            handle.write(f"{decode} {rnd.getrandbits(8)} {len(obj)} {len(out)} {len(rows)}\n")
            for row in rows:
                handle.write(" ".join(str(v) for v in row) + "\n")
            handle.write("\n".join(hfc_gen.words(obj)) + "\n")
            handle.write("\n".join(hfc_gen.words(out)) + "\n")
            total += len(rows)
    if case.notes:
        with open(os.path.join(args.out, "notes.txt"), "w") as handle:
            handle.write("\n".join(case.notes) + "\n")
    print(f"{args.case}: {len(case.objects)} objects, {total} blocks")
    if differences:
        with open(os.path.join(args.out, "differences.txt"), "w") as handle:
            handle.write("\n".join(differences) + "\n")
        for text in differences[:5]:
            print(text[:200])
        sys.exit(f"{len(differences)} blocks on which the model and the second decoder differ")


if __name__ == "__main__":
    main()
