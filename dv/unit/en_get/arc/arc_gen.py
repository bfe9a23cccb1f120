#!/usr/bin/env python3
"""Objects in the archive format for the en_get_arc testbench, with the output the model expects."""
import os
import random
import sys

import lz4.block

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                                "model"))
from enmodel import archive  # noqa: E402
from enmodel.block import HEADER_BYTES, compress_object  # noqa: E402


def lz4_compress(block):
    return lz4.block.compress(block, store_size=False)


def data_2to1(rng, length):
    words = [bytes(rng.randrange(256) for _ in range(rng.randrange(3, 12))) for _ in range(40)]
    out = bytearray()
    while len(out) < length:
        out += rng.choice(words) if rng.random() < 0.8 else bytes([rng.randrange(256)])
    return bytes(out[:length])


def damage(rng, obj):
    """One byte changed in the streams of an archive block, or its form byte made reserved."""
    pieces = archive.frame(obj)
    offsets, position = [], 0
    for header, payload, whole in pieces:
        slen, arc, _, _ = archive.header_fields(header)
        if whole and arc:
            offsets.append((position + HEADER_BYTES, slen))
        position += len(header) + len(payload)
    if not offsets:
        return obj
    start, slen = rng.choice(offsets)
    obj = bytearray(obj)
    if rng.random() < 0.3:
        obj[start + archive.D_FORM] |= 0x04
    else:
        obj[start + archive.DESC_BYTES + rng.randrange(slen - archive.DESC_BYTES)] ^= 0x10
    return bytes(obj)


def words(data):
    return [data[i:i + 32] for i in range(0, len(data), 32)]


def main():
    build, seed = sys.argv[1], int(sys.argv[2])
    count = int(sys.argv[3]) if len(sys.argv) > 3 else 24
    rng = random.Random(seed)
    lines = [str(count)]
    for _ in range(count):
        length = rng.choice((100, 5000, 65536, 70000, 131072 + 333))
        data = data_2to1(rng, length) if rng.random() < 0.8 else rng.randbytes(length)
        obj = archive.encode_object(compress_object(data, lz4_compress))
        if rng.random() < 0.25:
            obj = damage(rng, obj)
        mig = rng.random() < 0.5
        fmt = mig and rng.random() < 0.5
        if mig and fmt:
            out, bad = obj, False
        else:
            out, blocks = archive.decode_object(obj)
            bad = any(block["bad"] for block in blocks)
        go_ok = rng.random() < 0.8
        lines.append(f"O {int(mig)} {int(fmt)} {int(bad)} {int(go_ok)} {len(obj)} {len(out)}")
        for part in (obj, out):
            for word in words(part):
                lines.append(f"W {len(word)} {word[::-1].hex()}")
    with open(os.path.join(build, "arc.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
