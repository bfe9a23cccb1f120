#!/usr/bin/env python3
"""Objects compressed by the lz4 library, destination lists and the model's expected results."""
import os
import random
import struct
import sys

import lz4.block

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                                "model"))
from enmodel.block import (BLOCK_BYTES, HEADER_BYTES, compress_object,  # noqa: E402
                           pack_header, parse_object, unpack_header, crc32c)
from enmodel.lz4fmt import decode_block  # noqa: E402
from enmodel.readpath import decode_object, pieces  # noqa: E402

ST_OK, ST_DMA, ST_CORRUPT = 0, 5, 7
DST_BASE = 0x1_0000_0000
LIST_BASE = 0x8000_0000


def lz4_compress(block):
    return lz4.block.compress(block, store_size=False)


def data_2to1(rng, length):
    """Words drawn from a small vocabulary, which lz4 halves or better."""
    words = [bytes(rng.randrange(256) for _ in range(rng.randrange(3, 12))) for _ in range(40)]
    out = bytearray()
    while len(out) < length:
        out += rng.choice(words) if rng.random() < 0.8 else bytes([rng.randrange(256)])
    return bytes(out[:length])


def object_data(rng, length, kind):
    if kind == "random":
        return rng.randbytes(length)
    if kind == "mixed":
        out = bytearray()
        while len(out) < length:
            size = rng.choice((BLOCK_BYTES, 1000, 40000))
            out += rng.randbytes(size) if rng.random() < 0.4 else data_2to1(rng, size)
        return bytes(out[:length])
    return data_2to1(rng, length)


def corrupt(rng, obj, fault):
    """A stored object with one fault of the named kind."""
    blocks = parse_object(obj)
    index = rng.randrange(len(blocks))
    offset = sum(HEADER_BYTES + len(b["payload"]) for b in blocks[:index])
    header = bytearray(obj[offset:offset + HEADER_BYTES])
    obj = bytearray(obj)
    if fault == "crc":
        header[4] ^= 0x5A
    elif fault == "zero":
        header[2] |= 0x40
    elif fault == "arc":
        header[3] |= 0x40
    elif fault == "slen":
        word = struct.unpack("<Q", bytes(header))[0]
        slen = word & 0x1FFFF
        raw = bool(word >> 31 & 1)
        new = slen + 1 if raw else (0 if rng.random() < 0.5 else BLOCK_BYTES + 1)
        header = bytearray(pack_header(min(new, BLOCK_BYTES), raw, word >> 32))
        if new > BLOCK_BYTES:
            header[2] |= 0x01
    elif fault == "payload":
        info = blocks[index]
        if info["raw"] or len(info["payload"]) < 4:
            header[5] ^= 0x01
        else:
            position = offset + HEADER_BYTES + rng.randrange(len(info["payload"]))
            obj[position] ^= 0xFF
    obj[offset:offset + HEADER_BYTES] = header
    if fault == "cut":
        return bytes(obj[:len(obj) - rng.randrange(1, min(20, len(obj)))])
    if fault == "extra":
        return bytes(obj) + rng.randbytes(rng.randrange(1, 40))
    if fault == "tail":
        return bytes(obj) + rng.randbytes(rng.randrange(1, 8))
    if fault == "hcut":
        last = sum(HEADER_BYTES + len(b["payload"]) for b in blocks[:-1])
        return bytes(obj[:last + rng.randrange(1, HEADER_BYTES)]) if last else bytes(obj)
    if fault == "block":
        return bytes(obj) + pack_header(1, True, crc32c(b"\x00")) + b"\x00"
    return bytes(obj)


def make_list(rng, length, mode, base):
    """Entries as (address, size), each in its own region, and the bytes they hold."""
    if mode == "one":
        sizes = [length]
    else:
        sizes, left = [], length
        while left > 0:
            size = rng.choice((rng.randrange(1, 70), rng.randrange(1, 5000),
                               rng.randrange(4000, 40000)))
            sizes.append(size)
            left -= size
    if mode == "short":
        total = sum(sizes)
        while sizes and total >= length:
            total -= sizes.pop()
        if not sizes:
            sizes = [rng.randrange(1, length)] if length > 1 else []
    if mode == "surplus" or not sizes:
        sizes += [rng.randrange(1, 300) for _ in range(rng.randrange(1, 4))]
    entries = []
    address = base
    for size in sizes:
        address += rng.randrange(0, 200)
        entries.append((address, size))
        address += size + 64
    return entries


def main():
    build, seed, mix = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    rng = random.Random(seed)
    jobs = []
    sizes = {
        "clean": [1, 31, 32, 33, 100, 4096, 65535, 65536, 65537, 131072, 200003, 300000],
        "small": [1, 2, 7, 8, 9, 31, 32, 33, 63, 64, 65, 100, 500, 1000, 3000],
        "faults": [100, 20000, 65536, 70000, 140000, 200000],
        "tails": [70000, 140000, 200000],
        "rate": [1 << 20] * 4,
        "werr": [1, 33, 100, 4096, 65537, 200003],
    }[mix]
    count = {"clean": 14, "small": 40, "faults": 30, "tails": 8, "rate": 4, "werr": 12}[mix]
    for number in range(count):
        length = rng.choice(sizes) if mix != "rate" else sizes[number]
        kind = "2to1" if mix == "rate" else rng.choice(("2to1", "random", "mixed"))
        data = object_data(rng, length, kind)
        obj = compress_object(data, lz4_compress)
        fault = ""
        bad_word = -1
        list_mode = "one" if mix == "rate" else rng.choice(("exact", "surplus", "exact", "one"))
        list_err = False
        # every third job of this mix has its destination writes complete with err
        write_err = mix == "werr" and number % 3 == 1
        if mix == "faults":
            fault = rng.choice(("crc", "zero", "slen", "payload", "cut", "extra", "block", "short",
                                "listerr", "arc", "hfd", ""))
            if fault == "short":
                list_mode = "short"
            elif fault == "listerr":
                list_err = True
            elif fault == "hfd":
                bad_word = rng.randrange((len(obj) + 31) // 32)
            elif fault:
                obj = corrupt(rng, obj, fault)
        if mix == "tails":
            fault = ("tail", "hcut")[number % 2]
            obj = corrupt(rng, obj, fault)
        job = number % 16
        entries = make_list(rng, length, list_mode, DST_BASE + number * 0x100_0000)
        out, reason = decode_object(obj, length)
        held = sum(size for _, size in entries)
        if list_err or held < length or write_err:
            status = ST_DMA
        elif reason or bad_word >= 0:
            status = ST_CORRUPT
        else:
            status = ST_OK
            assert out == data
        jobs.append(dict(job=job, length=length, obj=obj, data=data, entries=entries,
                         status=status, list_err=list_err, write_err=write_err, bad_word=bad_word,
                         sgl=LIST_BASE + number * 0x10_0000))

    with open(os.path.join(build, "vectors.txt"), "w") as out:
        out.write(f"{len(jobs)}\n")
        for job in jobs:
            obj = job["obj"]
            out.write(f"J {job['job']} {job['length']} {len(obj)} {len(job['entries'])} "
                      f"{job['sgl']:x} {job['status']} {int(job['list_err'])} "
                      f"{int(job['write_err'])}\n")
            for address, size in job["entries"]:
                out.write(f"L {address:x} {size}\n")
            expect, _ = pieces(job["entries"], job["length"])
            good = job["status"] == ST_OK or (job["status"] == ST_DMA and not job["list_err"])
            out.write(f"E {len(expect)} {int(good)}\n")
            for address, offset, take in expect:
                out.write(f"X {address:x} {offset} {take}\n")
            words = [obj[i:i + 32] for i in range(0, len(obj), 32)]
            out.write(f"S {len(words)} {job['bad_word']}\n")
            for word in words:
                out.write(f"W {len(word)} {word[::-1].hex() or '0'}\n")
            data = job["data"]
            out.write(f"D {(len(data) + 31) // 32}\n")
            for i in range(0, len(data), 32):
                out.write(f"W {len(data[i:i + 32])} {data[i:i + 32][::-1].hex()}\n")
            # compressed blocks the parser will dispatch, with the stand-in decoder's output. The
            # parser finds the end of the object at its last word, so a block that runs past it
            # is still dispatched, with its payload completed by zero bytes, and ends the parse.
            blocks = []
            position, index = 0, 0
            nblocks = (job["length"] + BLOCK_BYTES - 1) // BLOCK_BYTES
            while index < nblocks and position + HEADER_BYTES <= len(obj):
                header = unpack_header(obj[position:position + HEADER_BYTES])
                size = min(BLOCK_BYTES, job["length"] - index * BLOCK_BYTES)
                payload = obj[position + HEADER_BYTES:position + HEADER_BYTES + header["slen"]]
                payload += bytes(header["slen"] - len(payload))
                end = position + HEADER_BYTES + header["slen"]
                last = index == nblocks - 1
                bad = (header["zero"] or
                       (header["raw"] and header["slen"] != size) or
                       (not header["raw"] and (header["slen"] == 0 or header["slen"] >= size)))
                if bad:
                    break
                if not header["raw"]:
                    decoded, error = decode_block(payload, size)
                    blocks.append((payload, size, decoded, error))
                if end >= len(obj) or last:
                    break
                position, index = end, index + 1
            out.write(f"B {len(blocks)}\n")
            for payload, size, decoded, error in blocks:
                pw = [payload[i:i + 32] for i in range(0, len(payload), 32)]
                ow = [decoded[i:i + 32] for i in range(0, len(decoded), 32)]
                out.write(f"C {len(payload)} {size} {len(pw)} {len(ow)} {error}\n")
                for word in pw:
                    out.write(f"W {len(word)} {word[::-1].hex()}\n")
                for word in ow:
                    out.write(f"W {len(word)} {word[::-1].hex()}\n")


if __name__ == "__main__":
    main()
