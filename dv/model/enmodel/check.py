"""Independent checks with the lz4, galois and crc32c packages."""

import importlib.metadata
import os
import tempfile

import crc32c as crc32c_package
import lz4.block
import numpy as np

from . import archive
from .block import BLOCK_BYTES, parse_object

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CACHE = os.environ.get("MODEL_CACHE", os.path.join(ROOT, "build", "model-cache"))

_tables = {}


def galois_field():
    """GF(2^8) of the galois package, which is imported here only because its import takes about
    0.5 s of CPU."""
    if "field" not in _tables:
        import galois

        # galois compiles GF(2) with numba for about 1 s of CPU unless it is set to plain Python
        galois.GF(2, compile="python-calculate")
        _tables["field"] = galois.GF(2**8, irreducible_poly=0x11D, compile="python-calculate")
    return _tables["field"]


def galois_products():
    field = galois_field()
    left = np.repeat(np.arange(256), 256)
    right = np.tile(np.arange(256), 256)
    product = field(left) * field(right)
    return np.array(product, dtype=np.uint8).reshape(256, 256)


def load_table(folder):
    """The galois product table from the cache in folder, computed and stored when the file is
    missing or does not load as a 256 by 256 byte table."""
    version = importlib.metadata.version("galois")
    path = os.path.join(folder, f"gf256_11d_galois_{version}.npy")
    try:
        table = np.load(path, allow_pickle=False)
        if table.shape == (256, 256) and table.dtype == np.uint8:
            return table
    except (OSError, ValueError, EOFError):
        pass

    # parallel preps may build the table together, so each one renames a whole file into place
    table = galois_products()
    os.makedirs(folder, exist_ok=True)
    handle, temporary = tempfile.mkstemp(dir=folder, suffix=".tmp")
    try:
        with os.fdopen(handle, "wb") as out:
            np.save(out, table, allow_pickle=False)
        os.replace(temporary, path)
    except BaseException:
        os.unlink(temporary)
        raise
    return table


def galois_table():
    """Products of every byte pair, computed by the galois package once per cache."""
    if "mul" not in _tables:
        _tables["mul"] = load_table(CACHE)
    return _tables["mul"]


def check_object(obj, data):
    """Every block of a compressed object decodes to its source block and carries its CRC32C."""
    decoded, coded = archive.decode_object(obj)
    for index, block in enumerate(coded):
        if block["bad"] or not block["whole"]:
            raise AssertionError(f"block {index}: archive block rejected or cut short")
    blocks = parse_object(decoded)
    expected_count = (len(data) + BLOCK_BYTES - 1) // BLOCK_BYTES
    if len(blocks) != expected_count:
        raise AssertionError(f"{len(blocks)} blocks, expected {expected_count}")
    for index, header in enumerate(blocks):
        source = data[index * BLOCK_BYTES:(index + 1) * BLOCK_BYTES]
        if header["zero"]:
            raise AssertionError(f"block {index}: reserved header bits set")
        if header["raw"]:
            decoded = header["payload"]
        else:
            if header["slen"] >= len(source):
                raise AssertionError(f"block {index}: compressed payload not shorter than block")
            decoded = lz4.block.decompress(header["payload"], uncompressed_size=len(source))
        if decoded != source:
            raise AssertionError(f"block {index}: payload does not decode to the source")
        if header["crc"] != crc32c_package.crc32c(source):
            raise AssertionError(f"block {index}: header CRC32C mismatch")


def check_stripes(obj, shards, crcs, k, m, unit, coef):
    """Data shards hold the layout, parity rows satisfy the code, CRCs match."""
    clen = len(obj)
    stripe = k * unit
    stripes = (clen + stripe - 1) // stripe
    table = galois_table()
    for s in range(stripes):
        base = s * stripe
        units = []
        for j in range(k):
            chunk = obj[base + j * unit:base + (j + 1) * unit]
            stored = shards[j][s * unit:s * unit + unit]
            if stored[:len(chunk)] != chunk or any(stored[len(chunk):]):
                raise AssertionError(f"stripe {s}: data shard {j} does not hold the layout")
            units.append(np.frombuffer(chunk.ljust(unit, b"\0"), dtype=np.uint8))
        width = len(shards[0][s * unit:s * unit + unit])
        for r in range(m):
            parity = np.zeros(width, dtype=np.uint8)
            for j in range(k):
                parity ^= table[coef[r][j]][units[j][:width]]
            stored = np.frombuffer(shards[k + r][s * unit:s * unit + width], dtype=np.uint8)
            if not np.array_equal(parity, stored):
                raise AssertionError(f"stripe {s}: parity row {r} does not match")
    for index, shard in enumerate(shards):
        if len(shard) % 64:
            raise AssertionError(f"shard {index}: length {len(shard)} not a multiple of 64")
        if crcs[index] != crc32c_package.crc32c(shard):
            raise AssertionError(f"shard {index}: CRC32C mismatch")


def check_columns(shards, coef, k, m):
    """Every byte column of the stored shards satisfies the coefficient matrix, in galois
    arithmetic: parity row r is the sum of c(r, j) times data byte j. galois multiplies in plain
    Python here, one call per byte, so it gives the 256 products of each coefficient once and the
    columns look them up."""
    field = galois_field()
    every = field(np.arange(256, dtype=np.uint8))
    products = {}
    width = len(shards[0])
    data = [np.frombuffer(shard.ljust(width, b"\0"), dtype=np.uint8) for shard in shards[:k]]
    for r in range(m):
        if len(shards[k + r]) != width:
            raise AssertionError(f"parity row {r}: {len(shards[k + r])} bytes for {width}")
        acc = field(np.frombuffer(shards[k + r], dtype=np.uint8))
        for j in range(k):
            c = coef[r][j]
            if c:
                if c not in products:
                    products[c] = np.array(field(c) * every, dtype=np.uint8)
                acc = acc + field(products[c][data[j]])
        failing = np.flatnonzero(acc)
        if failing.size:
            raise AssertionError(f"parity row {r} does not hold at column {failing[0]}")
