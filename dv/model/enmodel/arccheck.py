#!/usr/bin/env python3
"""Second decoder of the archive format, kept apart from the reference model.

It rebuilds the header and source form of an archive block, reports every rejection kind that
holds, and checks whole objects down to the uncompressed bytes with the lz4 and crc32c packages.
"""
# covers: REQ-ARC-001 REQ-ARC-010 REQ-ARC-020 REQ-ARC-030 REQ-ARC-031 REQ-ARC-041 REQ-ARC-050
import argparse
import struct
import sys

import crc32c
import lz4.block

BLOCK = 65536
HEADER = 8
DESCRIPTOR = 296
MARGIN = 512
MAX_LENGTH = 11
KRAFT = 1 << MAX_LENGTH
LIT_STREAMS = 8
SEQ_STREAMS = 4
STREAMS = LIT_STREAMS + SEQ_STREAMS
ARCHIVE_BIT = 1 << 30
RAW_BIT = 1 << 31
SLEN_MASK = (1 << 17) - 1

RESERVED = 1
SOURCE = 2
LENGTHS = 3
OVERSUB = 4
INCOMPLETE = 5
STORED = 6
SHORT = 7
LEFTOVER = 8
PARSE = 9
CRC = 10
KIND_NAMES = {
    RESERVED: "RESERVED",
    SOURCE: "SOURCE",
    LENGTHS: "LENGTHS",
    OVERSUB: "OVERSUB",
    INCOMPLETE: "INCOMPLETE",
    STORED: "STORED",
    SHORT: "SHORT",
    LEFTOVER: "LEFTOVER",
    PARSE: "PARSE",
    CRC: "CRC",
}


class CheckError(Exception):
    pass


# headers

def unpack_header(header):
    (word,) = struct.unpack("<Q", bytes(header[:HEADER]))
    return {
        "slen": word & SLEN_MASK,
        "zero": (word >> 17) & 0x1FFF,
        "archive": bool(word & ARCHIVE_BIT),
        "raw": bool(word & RAW_BIT),
        "crc": word >> 32,
    }


def pack_header(slen, raw, crc, archive=False):
    word = slen | (RAW_BIT if raw else 0) | (ARCHIVE_BIT if archive else 0) | (crc << 32)
    return struct.pack("<Q", word)


def framing_bad(fields):
    return fields["slen"] == 0 or fields["slen"] > BLOCK or (fields["archive"] and fields["raw"])


# byte classes

def read_extension(data, position, value):
    """Length extension bytes from position; None when they run past the end."""
    while True:
        if position >= len(data):
            return None, position
        byte = data[position]
        position += 1
        value += byte
        if byte != 255:
            return value, position


def classes(source, raw):
    """Per byte True for a literal, or None when an LZ4 source form does not parse."""
    n = len(source)
    if raw:
        return [True] * n
    literal = [False] * n
    p = 0
    while True:
        if p >= n:
            return None
        token = source[p]
        p += 1
        count = token >> 4
        if count == 15:
            count, p = read_extension(source, p, count)
            if count is None:
                return None
        if p + count > n:
            return None
        for index in range(p, p + count):
            literal[index] = True
        p += count
        if p == n:
            return literal
        if p + 2 > n:
            return None
        p += 2
        if token & 15 == 15:
            value, p = read_extension(source, p, 0)
            if value is None:
                return None


def split_streams(source, literal):
    streams = [bytearray() for _ in range(STREAMS)]
    lit_count = 0
    seq_count = 0
    for byte, is_literal in zip(source, literal):
        if is_literal:
            streams[lit_count % LIT_STREAMS].append(byte)
            lit_count += 1
        else:
            streams[LIT_STREAMS + seq_count % SEQ_STREAMS].append(byte)
            seq_count += 1
    return streams, lit_count, seq_count


# code construction

def leaf_depths(counts):
    """Symbols in the order q[0] to q[m-1] and bits[d], before the limit."""
    order = sorted((c, -s) for s, c in enumerate(counts) if c)
    leaves = [-negated for _, negated in order]
    m = len(leaves)
    bits = [0] * 64
    if m < 2:
        bits[1] = m
        return leaves, bits

    # two queues, leaf first on equal weight
    weight = [counts[s] for s in leaves]
    leaf_parent = [0] * m
    nodes = []
    node_parent = []
    heads = [0, 0]

    def take():
        if heads[0] < m and (heads[1] >= len(nodes) or weight[heads[0]] <= nodes[heads[1]]):
            heads[0] += 1
            return True, heads[0] - 1, weight[heads[0] - 1]
        heads[1] += 1
        return False, heads[1] - 1, nodes[heads[1] - 1]

    for _ in range(m - 1):
        first = take()
        second = take()
        index = len(nodes)
        nodes.append(first[2] + second[2])
        node_parent.append(None)
        for is_leaf, position, _ in (first, second):
            if is_leaf:
                leaf_parent[position] = index
            else:
                node_parent[position] = index

    node_depth = [0] * len(nodes)
    for index in range(len(nodes) - 2, -1, -1):
        node_depth[index] = node_depth[node_parent[index]] + 1
    for position in range(m):
        bits[node_depth[leaf_parent[position]] + 1] += 1
    return leaves, bits


def unlimited_depth(counts):
    _, bits = leaf_depths(counts)
    return max((d for d in range(64) if bits[d]), default=0)


def construct_lengths(counts):
    """Code lengths of one class from its 256 symbol counts."""
    leaves, bits = leaf_depths(counts)
    top = max((d for d in range(64) if bits[d]), default=0)
    if top > 24:
        raise CheckError(f"leaf depth {top} over 24")

    # limit
    for d in range(24, MAX_LENGTH, -1):
        while bits[d] > 0:
            j = d - 2
            while bits[j] == 0:
                j -= 1
            bits[d] -= 2
            bits[d - 1] += 1
            bits[j + 1] += 2
            bits[j] -= 1

    lengths = [0] * 256
    position = len(leaves) - 1
    for length in range(1, MAX_LENGTH + 1):
        for _ in range(bits[length]):
            lengths[leaves[position]] = length
            position -= 1
    return lengths


def canonical_codes(lengths):
    """Codeword of every symbol with a length, as {symbol: (code, length)}."""
    order = sorted((length, symbol) for symbol, length in enumerate(lengths) if length)
    codes = {}
    code = 0
    previous = None
    for length, symbol in order:
        if previous is not None:
            code = (code + 1) << (length - previous)
        codes[symbol] = (code, length)
        previous = length
    return codes


def stream_bits(stream, lengths):
    return sum(lengths[byte] for byte in stream)


def archive_length(source, raw):
    """Payload length of the archive form, or None when the source form does not parse."""
    literal = classes(source, raw)
    if literal is None:
        return None
    streams, _, _ = split_streams(source, literal)
    lit_lengths = construct_lengths(histogram(streams[:LIT_STREAMS]))
    seq_lengths = construct_lengths(histogram(streams[LIT_STREAMS:]))
    total = DESCRIPTOR
    for index, stream in enumerate(streams):
        lengths = lit_lengths if index < LIT_STREAMS else seq_lengths
        total += (stream_bits(stream, lengths) + 7) // 8
    return total


def histogram(streams):
    counts = [0] * 256
    for stream in streams:
        for byte in stream:
            counts[byte] += 1
    return counts


# descriptor checks

def kraft_sum(lengths):
    return sum(1 << (MAX_LENGTH - length) for length in lengths if 1 <= length <= MAX_LENGTH)


def code_kind(lengths, total):
    used = [length for length in lengths if length]
    if any(length > MAX_LENGTH for length in used):
        return LENGTHS
    if (total == 0) != (not used):
        return LENGTHS
    if kraft_sum(used) > KRAFT:
        return OVERSUB
    if len(used) == 1 and used[0] != 1:
        return INCOMPLETE
    if len(used) > 1 and kraft_sum(used) < KRAFT:
        return INCOMPLETE
    return None


def unpack_descriptor(payload):
    d = bytes(payload[:DESCRIPTOR])
    lit_lengths = []
    seq_lengths = []
    for index in range(128):
        lit_lengths += [d[40 + index] & 15, d[40 + index] >> 4]
        seq_lengths += [d[168 + index] & 15, d[168 + index] >> 4]
    return {
        "form": d[0],
        "n": int.from_bytes(d[1:4], "little"),
        "crc": int.from_bytes(d[4:8], "little"),
        "lit": int.from_bytes(d[8:11], "little"),
        "seq": int.from_bytes(d[11:14], "little"),
        "zero": d[14] | d[15] << 8,
        "slens": [d[16 + 2 * i] | d[17 + 2 * i] << 8 for i in range(STREAMS)],
        "lit_lengths": lit_lengths,
        "seq_lengths": seq_lengths,
    }


def descriptor_kinds(slen, desc):
    """Every kind 1 to 6 that holds for a descriptor and its block's stored length."""
    kinds = set()
    if desc["form"] >> 1 or desc["zero"]:
        kinds.add(RESERVED)
    n = desc["n"]
    raw = bool(desc["form"] & 1)
    if n == 0 or n > BLOCK or desc["lit"] + desc["seq"] != n or (raw and desc["seq"]):
        kinds.add(SOURCE)
    for lengths, total in ((desc["lit_lengths"], desc["lit"]), (desc["seq_lengths"], desc["seq"])):
        kind = code_kind(lengths, total)
        if kind is not None:
            kinds.add(kind)
    if slen != DESCRIPTOR + sum(desc["slens"]) or slen > n - MARGIN:
        kinds.add(STORED)
    return kinds


# streams

class Reader:
    """Codewords of one stream, most significant bit first."""

    def __init__(self, data, lengths):
        self.data = bytes(data)
        self.bits = 8 * len(self.data)
        self.position = 0
        self.table = [None] * KRAFT
        for symbol, (code, length) in canonical_codes(lengths).items():
            start = code << (MAX_LENGTH - length)
            for index in range(start, start + (1 << (MAX_LENGTH - length))):
                self.table[index] = (symbol, length)

    def peek(self):
        byte = self.position >> 3
        window = int.from_bytes(self.data[byte:byte + 3].ljust(3, b"\0"), "big")
        return (window >> (24 - MAX_LENGTH - (self.position & 7))) & (KRAFT - 1)

    def symbol(self):
        """Next symbol, or None when the stream ends first or holds no codeword here."""
        if self.position >= self.bits:
            return None
        entry = self.table[self.peek()]
        if entry is None or self.position + entry[1] > self.bits:
            return None
        self.position += entry[1]
        return entry[0]

    def tail_kind(self):
        left = self.bits - self.position
        if left >= 8:
            return LEFTOVER
        if left and self.data[-1] & ((1 << left) - 1):
            return LEFTOVER
        return None


def stream_symbols(payload, desc):
    """Symbols of each stream, and the kinds 7 and 8 that hold."""
    kinds = set()
    symbols = []
    offset = DESCRIPTOR
    for index in range(STREAMS):
        size = desc["slens"][index]
        data = payload[offset:offset + size]
        offset += size
        if index < LIT_STREAMS:
            count = (desc["lit"] + LIT_STREAMS - 1 - index) // LIT_STREAMS
            lengths = desc["lit_lengths"]
        else:
            count = (desc["seq"] + SEQ_STREAMS - 1 - (index - LIT_STREAMS)) // SEQ_STREAMS
            lengths = desc["seq_lengths"]
        reader = Reader(data, lengths)
        out = bytearray()
        for _ in range(count):
            value = reader.symbol()
            if value is None:
                kinds.add(SHORT)
                break
            out.append(value)
        else:
            kind = reader.tail_kind()
            if kind is not None:
                kinds.add(kind)
        symbols.append(bytes(out))
    return symbols, kinds


def rebuild(symbols, desc):
    """The source form in order, and whether it parses with exactly L_total literals."""
    lit_total = desc["lit"]
    seq_total = desc["seq"]
    literals = bytearray(lit_total)
    for index in range(lit_total):
        literals[index] = symbols[index % LIT_STREAMS][index // LIT_STREAMS]
    sequence = bytearray(seq_total)
    for index in range(seq_total):
        stream = LIT_STREAMS + index % SEQ_STREAMS
        sequence[index] = symbols[stream][index // SEQ_STREAMS]
    if desc["form"] & 1:
        return bytes(literals), True

    out = bytearray()
    lit = 0
    seq = 0

    def next_sequence():
        nonlocal seq
        if seq >= seq_total:
            return None
        seq += 1
        out.append(sequence[seq - 1])
        return sequence[seq - 1]

    def extension(value):
        while True:
            byte = next_sequence()
            if byte is None:
                return None
            value += byte
            if byte != 255:
                return value

    parses = False
    while True:
        token = next_sequence()
        if token is None:
            break
        count = token >> 4
        if count == 15:
            count = extension(count)
            if count is None:
                break
        if lit + count > lit_total:
            break
        out += literals[lit:lit + count]
        lit += count
        if lit == lit_total and seq == seq_total:
            parses = True
            break
        if next_sequence() is None or next_sequence() is None:
            break
        if token & 15 == 15 and extension(0) is None:
            break

    # bytes of a form that does not parse follow in class order
    out += sequence[seq:] + literals[lit:]
    return bytes(out), parses


# blocks

def decode_block(header, payload):
    """Header and payload out, the lowest of kinds 1 to 6 or the set of kinds 7 to 10 that hold.

    Returns (out, kinds, exact). A block of kind 1 to 6 comes back unchanged with kinds = {lowest}.
    exact is False when a short stream leaves the rebuilt bytes, and so kinds 9 and 10, open.
    """
    header = bytes(header)
    payload = bytes(payload)
    fields = unpack_header(header)
    if not fields["archive"] or fields["raw"]:
        raise CheckError("not an archive header")
    if len(payload) != fields["slen"]:
        raise CheckError(f"payload of {len(payload)} bytes under a stored length of "
                         f"{fields['slen']}")
    if fields["slen"] < DESCRIPTOR:
        return header + payload, {STORED}, True
    desc = unpack_descriptor(payload)
    early = descriptor_kinds(fields["slen"], desc)
    if early:
        return header + payload, {min(early)}, True

    symbols, kinds = stream_symbols(payload, desc)
    exact = SHORT not in kinds
    if exact:
        source, parses = rebuild(symbols, desc)
        if not parses:
            kinds.add(PARSE)
        elif crc32c.crc32c(source) != desc["crc"]:
            kinds.add(CRC)
    else:
        source = bytes(desc["n"])
    out_header = pack_header(desc["n"], desc["form"] & 1, fields["crc"])
    return out_header + source, kinds, exact


def encode_check(source, raw, payload):
    """Problems of an archive payload against the construction from its own source form."""
    problems = []
    literal = classes(source, raw)
    if literal is None:
        return ["source form does not parse"]
    streams, lit_count, seq_count = split_streams(source, literal)
    desc = unpack_descriptor(payload)
    lit_lengths = construct_lengths(histogram(streams[:LIT_STREAMS]))
    seq_lengths = construct_lengths(histogram(streams[LIT_STREAMS:]))
    if desc["lit"] != lit_count or desc["seq"] != seq_count:
        problems.append(f"totals {desc['lit']}/{desc['seq']}, classes give {lit_count}/{seq_count}")
    if desc["lit_lengths"] != lit_lengths:
        problems.append("literal code lengths differ from the construction")
    if desc["seq_lengths"] != seq_lengths:
        problems.append("sequence code lengths differ from the construction")
    for index, stream in enumerate(streams):
        lengths = lit_lengths if index < LIT_STREAMS else seq_lengths
        size = (stream_bits(stream, lengths) + 7) // 8
        if desc["slens"][index] != size:
            problems.append(f"stream {index} holds {desc['slens'][index]} bytes, expected {size}")
    return problems


# objects

def split_object(obj):
    """(header, payload) of each block, then the bytes that pass unframed."""
    obj = bytes(obj)
    blocks = []
    offset = 0
    while offset + HEADER <= len(obj):
        fields = unpack_header(obj[offset:offset + HEADER])
        end = offset + HEADER + fields["slen"]
        if framing_bad(fields) or end > len(obj):
            break
        blocks.append((obj[offset:offset + HEADER], obj[offset + HEADER:end]))
        offset = end
    return blocks, obj[offset:]


def decode_object(obj):
    """Decoded object and, per block, (kinds, exact) with kinds None for a block that passed."""
    blocks, tail = split_object(obj)
    out = bytearray()
    report = []
    for header, payload in blocks:
        fields = unpack_header(header)
        if fields["archive"] and not fields["raw"]:
            data, kinds, exact = decode_block(header, payload)
            out += data
            report.append((kinds, exact))
        else:
            out += header + payload
            report.append((None, True))
    out += tail
    return bytes(out), report


def check_object(obj, data=None, coded=None, plain=True, decompress=True):
    """Problems found in an object stream that holds archive blocks.

    Bytes after the last whole block are not checked. Every archive block must decode without a
    rejection, every block must then decompress with the lz4 library to bytes of its header's
    CRC32C, and with data given the object must give those bytes. With coded True every block
    must also be in the form that the choice of form calls for, with codes of the construction,
    and with coded False no block may be an archive block. With plain False only the archive
    blocks are checked, and with decompress False the lz4 step is left out.
    """
    problems = []
    blocks, _ = split_object(obj)
    restored = bytearray()
    for number, (header, payload) in enumerate(blocks):
        fields = unpack_header(header)
        where = f"block {number}"
        if fields["zero"]:
            problems.append(f"{where}: header bits 29:17 are {fields['zero']:#x}")
        if fields["archive"]:
            if coded is False:
                problems.append(f"{where}: archive block in an object that is not coded")
            data_out, kinds, _ = decode_block(header, payload)
            if kinds:
                names = " ".join(KIND_NAMES[k] for k in sorted(kinds))
                problems.append(f"{where}: rejected ({names})")
                continue
            source = data_out[HEADER:]
            desc = unpack_descriptor(payload)
            raw = bool(desc["form"] & 1)
            if coded:
                problems += [f"{where}: {text}" for text in encode_check(source, raw, payload)]
        else:
            if not plain:
                continue
            source = payload
            raw = fields["raw"]
            if coded:
                size = archive_length(source, raw)
                if size is not None and size <= len(source) - MARGIN:
                    problems.append(f"{where}: kept in its source form, archive form is {size} B "
                                    f"against {len(source)} B")
        if not decompress:
            continue
        if raw:
            block = source
        else:
            try:
                block = lz4.block.decompress(source, uncompressed_size=BLOCK)
            except lz4.block.LZ4BlockError as error:
                problems.append(f"{where}: lz4 refuses the block ({error})")
                continue
        if crc32c.crc32c(block) != fields["crc"]:
            problems.append(f"{where}: CRC32C {crc32c.crc32c(block):08x}, "
                            f"header {fields['crc']:08x}")
        restored += block
    if data is not None and bytes(restored) != bytes(data):
        problems.append(f"object gives {len(restored)} B that differ from the {len(data)} B "
                        "expected")
    return problems


# per object: coded, plain blocks checked, lz4 step
MODES = {
    "1": (True, True, True),
    "0": (False, True, True),
    "a": (None, False, True),
    "d": (None, False, False),
}


def read_hex(path):
    """Objects of a file of hex lines, one object a line."""
    with open(path) as handle:
        return [bytes.fromhex(line.strip()) for line in handle if line.strip()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("objects", help="file of objects, one hex line each")
    parser.add_argument("--coded", help="file of one mode a line: 1 for an object that is coded, "
                        "0 for one that is not, a to check its archive blocks alone, d to decode "
                        "them without the lz4 step")
    args = parser.parse_args()
    objects = read_hex(args.objects)
    flags = ["a"] * len(objects)
    if args.coded:
        with open(args.coded) as handle:
            flags = [line.strip() for line in handle if line.strip()]
        if len(flags) != len(objects):
            sys.exit(f"{len(flags)} flags for {len(objects)} objects")
    failed = 0
    blocks = 0
    for number, (obj, mode) in enumerate(zip(objects, flags)):
        blocks += len(split_object(obj)[0])
        coded, plain, decompress = MODES[mode]
        problems = check_object(obj, coded=coded, plain=plain, decompress=decompress)
        for text in problems[:10]:
            print(f"object {number}: {text}")
        failed += bool(problems)
    print(f"arccheck: {len(objects)} objects, {blocks} blocks, {failed} with problems")
    return 1 if failed or not objects else 0


if __name__ == "__main__":
    sys.exit(main())
