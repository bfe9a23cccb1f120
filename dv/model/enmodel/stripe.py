"""Shard layout, padding, parity and shard CRCs."""

import numpy as np

from .block import crc32c

GF_POLY = 0x11D
LINE = 64
UNIT_BYTES = {0: 4096, 1: 8192, 2: 16384}


def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a & 0x100:
            a ^= GF_POLY
    return product


def _mul_table():
    """gf_mul of every byte pair, one bit of b at a time across the table."""
    values = np.arange(256)
    table = np.zeros((256, 256), dtype=np.int64)
    power = values.copy()
    for bit in range(8):
        table[:, values >> bit & 1 == 1] ^= power[:, None]
        power = power << 1
        power[power & 0x100 != 0] ^= GF_POLY
    return table.astype(np.uint8)


MUL = _mul_table()
INV = [0] * 256
for _a in range(1, 256):
    INV[_a] = int(np.nonzero(MUL[_a] == 1)[0][0])


def gf_inv(a):
    if a == 0:
        raise ZeroDivisionError("zero has no inverse in GF(2^8)")
    return INV[a]


def cauchy(k, m):
    """Cauchy coefficients c(r, j) = 1 / (x_r + y_j) with y_j = j and x_r = k + r."""
    return [[gf_inv((k + r) ^ j) for j in range(k)] for r in range(m)]


def replication(m):
    return [[1] for _ in range(m)]


def ceil64(value):
    return (value + LINE - 1) // LINE * LINE


def floor64(value):
    return value // LINE * LINE


def shard_lengths(clen, k, unit):
    """Data shard lengths; parity shards have the length of shard 0."""
    stripe = k * unit
    full, rest = divmod(clen, stripe)
    lengths = []
    for j in range(k):
        length = full * unit
        if rest > j * unit:
            length += min(unit, ceil64(rest - j * unit))
        lengths.append(length)
    return lengths


def max_clen(bufsize, k, unit):
    """Largest clen whose shards fit buffers of bufsize bytes."""
    return (bufsize // unit) * k * unit + floor64(bufsize % unit)


def data_shards(obj, k, unit):
    obj = bytes(obj)
    stripe = k * unit
    lengths = shard_lengths(len(obj), k, unit)
    shards = [bytearray(length) for length in lengths]
    for x in range(0, len(obj), unit):
        s, y = divmod(x, stripe)
        j = y // unit
        chunk = obj[x:x + unit]
        start = s * unit
        shards[j][start:start + len(chunk)] = chunk
    return [bytes(shard) for shard in shards]


def parity_shards(data, coef, m):
    """Parity rows from padded data shards; missing units count as zero."""
    length = len(data[0]) if data else 0
    rows = []
    for r in range(m):
        acc = np.zeros(length, dtype=np.uint8)
        for j, shard in enumerate(data):
            c = coef[r][j]
            if c == 0 or not shard:
                continue
            column = np.frombuffer(shard, dtype=np.uint8)
            acc[:len(column)] ^= MUL[c][column]
        rows.append(acc.tobytes())
    return rows


def encode(obj, k, m, unit, coef):
    """All k + m shards of a compressed object and their CRC32C values."""
    data = data_shards(obj, k, unit)
    parity = parity_shards(data, coef, m)
    shards = data + parity
    return shards, [crc32c(shard) for shard in shards]
