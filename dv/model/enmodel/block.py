"""Block header, raw rule and CRC32C of the stored object."""

import math
import struct

import numpy as np

BLOCK_BYTES = 65536
HEADER_BYTES = 8
RAW_BIT = 1 << 31
SLEN_MASK = (1 << 17) - 1

# reflected castagnoli polynomial
CRC32C_POLY = 0x82F63B78


def _table():
    table = []
    for index in range(256):
        crc = index
        for _ in range(8):
            crc = (crc >> 1) ^ (CRC32C_POLY if crc & 1 else 0)
        table.append(crc)
    return table


CRC32C_TABLE = _table()


def _slice_tables():
    tables = [CRC32C_TABLE]
    for _ in range(3):
        prev = tables[-1]
        tables.append([(prev[i] >> 8) ^ CRC32C_TABLE[prev[i] & 0xFF] for i in range(256)])
    return tables


T0, T1, T2, T3 = _slice_tables()


def _serial_update(crc, data):
    count = len(data)
    head = count & ~3
    t0, t1, t2, t3 = T0, T1, T2, T3
    for (word,) in struct.iter_unpack("<I", data[:head]):
        crc ^= word
        crc = t3[crc & 0xFF] ^ t2[(crc >> 8) & 0xFF] ^ t1[(crc >> 16) & 0xFF] ^ t0[crc >> 24]
    for byte in data[head:]:
        crc = (crc >> 8) ^ t0[(crc ^ byte) & 0xFF]
    return crc


# The data is cut into lanes that numpy runs side by side, and the lane registers are then
# folded together. This holds because the update is linear: crc(x, A + B) is crc(x, A) carried
# over |B| zero bytes, xor crc(0, B).
_lanes = {}


def _lane_tables(width):
    """Byte table as an array, and the tables that carry a register over width zero bytes."""
    if width not in _lanes:
        table = np.array(T0, dtype=np.uint32)
        shifts = 8 * np.arange(4, dtype=np.uint32)
        values = (np.arange(256, dtype=np.uint32)[None, :] << shifts[:, None]).ravel()
        for _ in range(width):
            values = (values >> 8) ^ table[values & 0xFF]
        _lanes[width] = table, [values[256 * i:256 * i + 256].tolist() for i in range(4)]
    return _lanes[width]


def crc32c_update(crc, data):
    """Raw register update, no inversion."""
    data = memoryview(bytes(data))
    if len(data) < 4096:
        return _serial_update(crc, data)

    # lane width near the square root of a sixteenth of the length, a power of two
    width = 1 << max(4, round(math.log2(len(data) / 16) / 2))
    lanes = len(data) // width
    body = lanes * width
    table, (s0, s1, s2, s3) = _lane_tables(width)
    columns = np.frombuffer(data[:body], dtype=np.uint8).reshape(lanes, width).T.copy()
    registers = np.zeros(lanes, dtype=np.uint32)
    registers[0] = crc
    for column in columns:
        registers = (registers >> 8) ^ table[(registers ^ column) & 0xFF]

    # fold
    folded = 0
    for value in registers.tolist():
        folded = (s0[folded & 0xFF] ^ s1[(folded >> 8) & 0xFF] ^ s2[(folded >> 16) & 0xFF]
                  ^ s3[folded >> 24] ^ value)
    return _serial_update(folded, data[body:])


def crc32c(data, crc=0):
    """CRC32C with initial value and final xor 0xFFFFFFFF; crc continues a previous result."""
    return crc32c_update(crc ^ 0xFFFFFFFF, data) ^ 0xFFFFFFFF


def pack_header(slen, raw, crc):
    assert 0 <= slen <= BLOCK_BYTES
    word = slen | (RAW_BIT if raw else 0) | (crc << 32)
    return struct.pack("<Q", word)


def unpack_header(header):
    (word,) = struct.unpack("<Q", bytes(header[:8]))
    return {
        "slen": word & SLEN_MASK,
        "raw": bool(word & RAW_BIT),
        "zero": (word >> 17) & 0x3FFF,
        "crc": word >> 32,
    }


def split_blocks(data):
    return [data[offset:offset + BLOCK_BYTES] for offset in range(0, len(data), BLOCK_BYTES)]


def encode_block(block, compress):
    """Header and payload of one block under the raw rule."""
    block = bytes(block)
    payload = compress(block)
    raw = len(payload) >= len(block)
    if raw:
        payload = block
    return pack_header(len(payload), raw, crc32c(block)) + payload


def compress_object(data, compress=None):
    """Concatenated headers and payloads of every 64 KiB block; its length is clen."""
    if compress is None:
        from .lzc import compress
    return b"".join(encode_block(block, compress) for block in split_blocks(bytes(data)))


def worst_case_clen(length):
    blocks = (length + BLOCK_BYTES - 1) // BLOCK_BYTES
    return length + HEADER_BYTES * blocks


def parse_object(obj):
    """Headers and payloads of a compressed object, in block order."""
    obj = bytes(obj)
    blocks = []
    offset = 0
    while offset < len(obj):
        header = unpack_header(obj[offset:offset + HEADER_BYTES])
        offset += HEADER_BYTES
        header["payload"] = obj[offset:offset + header["slen"]]
        offset += header["slen"]
        blocks.append(header)
    if offset != len(obj):
        raise ValueError("object ends inside a block")
    return blocks
