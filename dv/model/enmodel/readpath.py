"""GET and SCRUB: record checks, verify pass, rebuild, object parsing and the writes they make."""

import struct
from dataclasses import dataclass

import lz4.block
import numpy as np

from . import archive, lrc
from . import tier as tiers
from .block import BLOCK_BYTES, HEADER_BYTES, crc32c, unpack_header, worst_case_clen
from .check import galois_field, galois_table
from .lz4fmt import ERR_OK, decode_block
from .stripe import UNIT_BYTES, encode, max_clen, shard_lengths

REC_BYTES = 320
SGLE_BYTES = 16
REPORT_BYTES = 16
SHARDS = 20


class ReadError(Exception):
    pass


@dataclass
class Record:
    version: int
    profile: int
    k: int
    m: int
    tier: int
    pool: int
    unit: int
    policy: int
    length: int
    clen: int
    ctime: int
    handles: list
    crcs: list
    format: int = 0
    l: int = 0

    @classmethod
    def unpack(cls, raw):
        fields = struct.unpack_from("<8B", raw, 0)
        length, clen, ctime = struct.unpack_from("<QQQ", raw, 8)
        handles = list(struct.unpack_from(f"<{SHARDS}Q", raw, 64))
        crcs = list(struct.unpack_from(f"<{SHARDS}I", raw, 224))
        return cls(*fields, length, clen, ctime, handles, crcs, raw[32], raw[33])

    def pack(self):
        raw = bytearray(REC_BYTES)
        struct.pack_into("<8B", raw, 0, self.version, self.profile, self.k, self.m, self.tier,
                         self.pool, self.unit, self.policy)
        struct.pack_into("<QQQ", raw, 8, self.length, self.clen, self.ctime)
        raw[32] = self.format
        raw[33] = self.l
        struct.pack_into(f"<{SHARDS}Q", raw, 64, *self.handles)
        struct.pack_into(f"<{SHARDS}I", raw, 224, *self.crcs)
        return bytes(raw)

    @property
    def unit_bytes(self):
        return UNIT_BYTES[self.unit]

    def lengths(self):
        """Lengths of the k data shards and m parity shards."""
        data = shard_lengths(self.clen, self.k, self.unit_bytes)
        return data + [data[0]] * self.m

    def valid(self, profiles):
        if self.version != 1 or not 1 <= self.k <= 16 or self.m > 4 or self.unit == 3:
            return False
        if self.length == 0 or self.clen == 0 or self.profile >= len(profiles):
            return False
        profile = profiles[self.profile]
        return profile.k == self.k and profile.m == self.m and profile.l == self.l


@dataclass
class Outcome:
    status: int
    record: Record = None
    erased: int = 0
    result: int = 0
    note: str = ""
    data: bytes = b""
    placement: object = None
    handles: list = None
    crcs: list = None
    clen: int = 0


def popcount(value):
    return bin(value).count("1")


def read_record(mem, address):
    if mem.error(address, REC_BYTES, "r"):
        raise ReadError("record read")
    return Record.unpack(mem.read(address, REC_BYTES))


def read_shards(mem, record, skip=0):
    """Every shard not in skip, and the set of those whose CRC32C differs from the record."""
    lengths = record.lengths()
    shards, failed = {}, 0
    for index in range(record.k + record.m):
        if skip >> index & 1:
            continue
        handle, length = record.handles[index], lengths[index]
        if length and mem.error(handle, length, "r"):
            raise ReadError(f"shard {index} read")
        shard = mem.read(handle, length)
        if crc32c(shard) != record.crcs[index]:
            failed |= 1 << index
        shards[index] = shard
    return shards, failed


# rebuild
def survivors(erased, k, m):
    """The survivor set of release 1.0, the k lowest-index shards outside erased."""
    return [i for i in range(k + m) if not erased >> i & 1][:k]


def repair_plan(record, coef, erased):
    """Rows, survivor set and outcome of the repair plan, from the profile's registers."""
    return lrc.outcome(coef, record.k, record.m, record.l, erased)


def rebuild(record, coef, erased, shards, rows=None):
    """Data shards with the erased ones solved from the chosen parity rows and the data shards
    of their supports."""
    k = record.k
    lengths = record.lengths()
    missing = [j for j in range(k) if erased >> j & 1]
    data = [shards.get(j) for j in range(k)]
    if not missing:
        return data, []
    if rows is None:
        rows = repair_plan(record, coef, erased)["rows"]
    field = galois_field()
    system = field(np.array(lrc.system(coef, k, erased, rows), dtype=np.uint8))
    inverse = np.array(np.linalg.inv(system), dtype=np.uint8)
    table = galois_table()
    width = lengths[0]

    def column(index):
        return np.frombuffer(shards[index].ljust(width, b"\0"), dtype=np.uint8)

    # each chosen row less its surviving data shards
    syndromes = []
    for r in lrc.bits(rows):
        acc = column(k + r).copy()
        for j in range(k):
            if coef[r][j] and not erased >> j & 1:
                acc ^= table[coef[r][j]][column(j)]
        syndromes.append(acc)

    for u, j in enumerate(missing):
        acc = np.zeros(width, dtype=np.uint8)
        for t, syndrome in enumerate(syndromes):
            if inverse[u][t]:
                acc ^= table[inverse[u][t]][syndrome]
        data[j] = acc[:lengths[j]].tobytes()
    return data, missing


def destripe(record, data):
    obj = bytearray(record.clen)
    unit = record.unit_bytes
    stripe = record.k * unit
    for x in range(0, record.clen, unit):
        s, y = divmod(x, stripe)
        take = min(unit, record.clen - x)
        obj[x:x + take] = data[y // unit][s * unit:s * unit + take]
    return bytes(obj)


def decode_object(obj, length):
    """Uncompressed bytes and the reason the object is corrupt, or an empty reason."""
    out = bytearray()
    position = 0
    blocks = (length + BLOCK_BYTES - 1) // BLOCK_BYTES
    for index in range(blocks):
        size = min(BLOCK_BYTES, length - index * BLOCK_BYTES)
        if position + HEADER_BYTES > len(obj):
            return bytes(out), f"block {index}: header past clen"
        header = unpack_header(obj[position:position + HEADER_BYTES])
        position += HEADER_BYTES
        payload = obj[position:position + header["slen"]]
        position += header["slen"]
        if header["zero"]:
            return bytes(out), f"block {index}: reserved header bits set"
        if position > len(obj):
            return bytes(out), f"block {index}: payload past clen"
        if header["raw"]:
            if header["slen"] != size:
                return bytes(out), f"block {index}: raw length {header['slen']} for {size}"
            block = payload
        else:
            if header["slen"] == 0 or header["slen"] >= size:
                return bytes(out), f"block {index}: compressed length {header['slen']}"
            block, error = decode_block(payload, size)
            if error != ERR_OK:
                return bytes(out), f"block {index}: decompressor error {error}"
            library = lz4.block.decompress(payload, uncompressed_size=size)
            if library != block:
                raise AssertionError(f"block {index}: lz4 library decodes differently")
        if crc32c(block) != header["crc"]:
            return bytes(out), f"block {index}: CRC mismatch"
        out += block
    if position != len(obj):
        return bytes(out), "last payload does not end at clen"
    return bytes(out), ""


def decode_stored(obj, length):
    """decode_object after the archive decoder, whose rejected blocks make the object corrupt."""
    obj, blocks = archive.decode_object(obj)
    bad = [index for index, block in enumerate(blocks) if block["bad"]]
    if bad:
        kinds = sorted(blocks[bad[0]]["kinds"])
        return b"", f"block {bad[0]}: archive block rejected, kinds {kinds}"
    return decode_object(obj, length)


# destination list
def read_list(mem, sgl, count):
    """Entries up to the first that cannot be read, and whether one could not."""
    entries = []
    for index in range(count):
        address = sgl + SGLE_BYTES * index
        if mem.error(address, SGLE_BYTES, "r"):
            return entries, True
        entries.append(struct.unpack("<QI", mem.read(address, 12)))
    return entries, False


def pieces(entries, length):
    """(address, offset, count) pieces that take length bytes in list order."""
    out, offset = [], 0
    for address, size in entries:
        if offset >= length:
            break
        take = min(size, length - offset)
        out.append((address, offset, take))
        offset += take
    return out, offset


# calls
def get(dev, command):
    outcome = Outcome(tiers.ST_OK)
    try:
        record = read_record(dev.mem, command.record)
    except ReadError as error:
        return Outcome(tiers.ST_DMA_ERROR, note=str(error))
    outcome.record = record
    if not record.valid(dev.profiles):
        outcome.status = tiers.ST_INVALID
        return outcome

    entries, list_error = read_list(dev.mem, command.sgl, command.sglcnt)
    parts, total = pieces(entries, record.length)
    erased = command.erase & ((1 << (record.k + record.m)) - 1)
    try:
        shards, failed = read_shards(dev.mem, record, erased)
    except ReadError as error:
        outcome.note = str(error)
        shards, failed = None, 0
    erased |= failed
    outcome.erased = outcome.result = erased

    def unknown(status, note):
        outcome.status, outcome.note = status, note
        for address, _, count in parts:
            dev.expect_unknown(address, count)
        return outcome

    if shards is None:
        return unknown(tiers.ST_DMA_ERROR, outcome.note)
    # the destination list is read only once the verify pass allows a rebuild
    if popcount(erased) > record.m:
        outcome.status = tiers.ST_UNRECOVERABLE
        outcome.note = f"{popcount(erased)} erasures"
        return outcome
    coef = dev.profiles[record.profile].matrix()
    plan = repair_plan(record, coef, erased)
    if plan["outcome"] == lrc.UNRECOVERABLE:
        outcome.status, outcome.note = tiers.ST_UNRECOVERABLE, "too few parity rows"
        return outcome
    outcome.result = erased | plan["survivors"] << 32

    # a singular rebuild is known before the destination list is read
    if plan["outcome"] == lrc.SINGULAR:
        outcome.status, outcome.note = tiers.ST_SINGULAR, "singular decode matrix"
        return outcome
    if list_error:
        return unknown(tiers.ST_DMA_ERROR, "list fetch")
    if total < record.length:
        return unknown(tiers.ST_DMA_ERROR, "short list")

    data, rebuilt = rebuild(record, coef, erased, shards, plan["rows"])
    bad = [j for j in rebuilt if crc32c(data[j]) != record.crcs[j]]
    out, reason = decode_stored(destripe(record, data), record.length)
    if any(dev.mem.error(address, count, "w") for address, _, count in parts):
        return unknown(tiers.ST_DMA_ERROR, "destination write")
    if bad:
        return unknown(tiers.ST_DATA_CORRUPT, f"rebuilt shard {bad[0]} CRC mismatch")
    if reason:
        return unknown(tiers.ST_DATA_CORRUPT, reason)
    for address, offset, count in parts:
        dev.expect_write(address, out[offset:offset + count])
    outcome.data = out
    return outcome


def stripe_check(record, coef, shards):
    """Parity rows that do not sum to zero, for every stripe."""
    k, m, unit = record.k, record.m, record.unit_bytes
    width = record.lengths()[0]
    stripes = (width + unit - 1) // unit
    table = galois_table()
    columns = [np.frombuffer(shards[i].ljust(width, b"\0"), dtype=np.uint8)
               for i in range(k + m)]
    bad = [0] * stripes
    for r in range(m):
        acc = columns[k + r].copy()
        for j in range(k):
            if coef[r][j]:
                acc ^= table[coef[r][j]][columns[j]]
        for s in range(stripes):
            if acc[s * unit:(s + 1) * unit].any():
                bad[s] |= 1 << r
    return bad


def scrub(dev, command):
    outcome = Outcome(tiers.ST_OK)
    try:
        record = read_record(dev.mem, command.record)
    except ReadError as error:
        return Outcome(tiers.ST_DMA_ERROR, note=str(error))
    outcome.record = record
    if not record.valid(dev.profiles):
        outcome.status = tiers.ST_INVALID
        return outcome
    capacity = command.auxlen
    try:
        shards, failed = read_shards(dev.mem, record)
    except ReadError as error:
        outcome.status, outcome.note = tiers.ST_DMA_ERROR, str(error)
        dev.expect_unknown(command.aux, REPORT_BYTES * capacity)
        return outcome
    bad = stripe_check(record, dev.profiles[record.profile].matrix(), shards)
    failing = [(s, rows) for s, rows in enumerate(bad) if rows]
    report = b"".join(struct.pack("<IIQ", s, rows, 0) for s, rows in failing[:capacity])
    if report and dev.mem.error(command.aux, len(report), "w"):
        outcome.status, outcome.note = tiers.ST_DMA_ERROR, "report write"
        dev.expect_unknown(command.aux, len(report))
        return outcome
    if report:
        dev.expect_write(command.aux, report)
    count = len(failing)
    outcome.result = (count & 0xFFFF) | (int(count > capacity) << 16) | (failed << 32)
    outcome.erased = failed
    outcome.note = f"{count} failing stripes"
    return outcome


def migrate(dev, command):
    """Returns the outcome and, for OK, the new placement, handles and CRCs."""
    outcome = Outcome(tiers.ST_OK)
    try:
        record = read_record(dev.mem, command.record)
    except ReadError as error:
        return Outcome(tiers.ST_DMA_ERROR, note=str(error))
    outcome.record = record
    if not record.valid(dev.profiles):
        outcome.status = tiers.ST_INVALID
        return outcome

    # verify pass before any allocation
    erased = command.erase & ((1 << (record.k + record.m)) - 1)
    try:
        shards, failed = read_shards(dev.mem, record, erased)
    except ReadError as error:
        outcome.status, outcome.note = tiers.ST_DMA_ERROR, str(error)
        return outcome
    erased |= failed
    outcome.erased = erased
    if popcount(erased) > record.m:
        outcome.status, outcome.note = tiers.ST_UNRECOVERABLE, f"{popcount(erased)} erasures"
        return outcome
    coef = dev.profiles[record.profile].matrix()
    plan = repair_plan(record, coef, erased)
    if plan["outcome"] == lrc.UNRECOVERABLE:
        outcome.status, outcome.note = tiers.ST_UNRECOVERABLE, "too few parity rows"
        return outcome

    # decoding can lengthen an archive object up to the worst case of a PUT
    policy = dev.policies[record.policy & 0x3F]
    size = worst_case_clen(record.length) if record.format & 1 else record.clen
    placement = tiers.place_migrate(policy, dev.profiles, dev.pools, record.length, size,
                                    dev.clock, record.ctime, record.tier)
    outcome.placement = placement
    if placement.status != tiers.ST_OK:
        outcome.status = placement.status
        return outcome

    # allocation, rebuild and the new stripes
    pool = dev.pools[placement.pool]
    handles = pool.take(dev.mem, placement.k + placement.m)
    outcome.handles = handles
    lost = plan["outcome"] == lrc.SINGULAR
    if lost:
        lengths = record.lengths()
        data = [shards.get(j) or bytes(lengths[j]) for j in range(record.k)]
        bad = []
    else:
        data, rebuilt = rebuild(record, coef, erased, shards, plan["rows"])
        bad = [j for j in rebuilt if crc32c(data[j]) != record.crcs[j]]
    obj = destripe(record, data)
    rejected = []
    if placement.format:
        obj = archive.encode_object(obj)
    else:
        obj, blocks = archive.decode_object(obj)
        rejected = [index for index, block in enumerate(blocks) if block["bad"]]
    pool_size = dev.pools[placement.pool].bufsize
    if not lost and not bad and len(obj) > max_clen(pool_size, placement.k,
                                                    UNIT_BYTES[placement.unit]):
        raise ValueError(f"decoded object of {len(obj)} bytes overflows the new buffers")
    new_shards, crcs = encode(obj, placement.k, placement.m, UNIT_BYTES[placement.unit],
                              dev.profiles[placement.profile].matrix())
    new_record = Record(1, placement.profile, placement.k, placement.m, placement.tier,
                        placement.pool, placement.unit, record.policy, record.length,
                        len(obj), record.ctime,
                        handles + [0] * (SHARDS - len(handles)), crcs + [0] * (SHARDS - len(crcs)),
                        placement.format, placement.l)
    write_error = any(shard and dev.mem.error(handle, len(shard), "w")
                      for handle, shard in zip(handles, new_shards))
    # a singular MIGRATE writes no record, so only its shard writes can fail
    if not lost:
        write_error = write_error or dev.mem.error(command.aux, REC_BYTES, "w")
    if write_error or lost or bad or rejected:
        if write_error:
            outcome.status, outcome.note = tiers.ST_DMA_ERROR, "shard or record write"
        elif lost:
            outcome.status, outcome.note = tiers.ST_SINGULAR, "singular decode matrix"
        elif bad:
            outcome.status, outcome.note = tiers.ST_DATA_CORRUPT, f"rebuilt shard {bad[0]}"
        else:
            outcome.status = tiers.ST_DATA_CORRUPT
            outcome.note = f"archive block {rejected[0]} rejected"
        for handle, shard in zip(handles, new_shards):
            dev.expect_unknown(handle, len(shard))
        dev.give_back(placement.pool, handles)
        return outcome
    for handle, shard in zip(handles, new_shards):
        dev.expect_write(handle, shard)
    dev.expect_write(command.aux, new_record.pack())
    outcome.crcs = crcs
    outcome.clen = len(obj)
    outcome.result = placement.k | placement.m << 8 | erased << 32
    return outcome
