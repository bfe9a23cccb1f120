"""Command-level model of the block: registers, rings, lists, PUT and completions."""

import struct
from dataclasses import dataclass, field

from . import archive, readpath
from . import tier as tiers
from .block import compress_object
from .memory import Memory
from .stripe import UNIT_BYTES, encode
from .tier import Placement, Policy, Pool, Profile, TierEntry

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
RESP_OKAY = 0
RESP_SLVERR = 2

OP_PUT = 1
OP_GET = 2
OP_MIGRATE = 3
OP_SCRUB = 4

SQE_BYTES = 64
CQE_BYTES = 32
SGLE_BYTES = 16
REC_BYTES = 320
VERSION = 0x10002

# an age must stay this many ns below every threshold above it, because the clock keeps running
# while a simulation admits the command
AGE_MARGIN = 100_000_000

# checked bytes of a cq entry
CQ_MASK_BASE = 0x0F00007F
CQ_MASK_PLACED = 0x00000F00
CQ_MASK_CLEN = 0x0000F000
CQ_MASK_RESULT = 0x00FF0000
CQ_MASK_LEN = 0x0F000000


@dataclass
class Queue:
    sq: int = 0
    cq: int = 0
    size: int = 0
    enable: bool = False
    drain: bool = False
    weight: int = 0
    sq_tail: int = 0
    sq_head: int = 0
    cq_head: int = 0
    cq_tail: int = 0
    phase: int = 1
    msi_lo: int = 0
    msi_hi: int = 0
    msi_data: int = 0
    coal: int = 0
    ring_error: bool = False
    lost: int = 0

    @property
    def entries(self):
        return 1 << self.size if self.size else 1

    def pending(self):
        return self.sq_head != self.sq_tail

    def cq_free(self):
        return (self.cq_tail + 1) % self.entries != self.cq_head


@dataclass
class Command:
    opcode: int
    policy: int
    cmd_id: int
    erase: int
    length: int
    ctime: int
    sgl: int
    sglcnt: int
    record: int
    aux: int
    auxlen: int

    @classmethod
    def unpack(cls, raw):
        (opcode, policy, cmd_id, erase, length, ctime, sgl, sglcnt, _, record, aux,
         auxlen, _) = struct.unpack("<BBHIQQQIIQQII", raw)
        return cls(opcode, policy, cmd_id, erase, length, ctime, sgl, sglcnt, record, aux, auxlen)

    def pack(self):
        return struct.pack("<BBHIQQQIIQQII", self.opcode, self.policy, self.cmd_id, self.erase,
                           self.length, self.ctime, self.sgl, self.sglcnt, 0, self.record,
                           self.aux, self.auxlen, 0)


@dataclass
class Completion:
    queue: int
    slot: int
    sq_index: int
    status: int
    address: int
    entry: bytes
    mask: int
    written: bool
    placement: Placement = None
    handles: list = field(default_factory=list)
    crcs: list = field(default_factory=list)
    clen: int = 0
    obj: bytes = b""
    source: bytes = b""
    record: int = 0
    tried: int = None
    note: str = ""
    opcode: int = OP_PUT
    result: int = None
    erased: int = 0
    length: int = 0
    coef: list = None


def pack_record(policy, placement, length, clen, ctime, handles, crcs):
    record = bytearray(REC_BYTES)
    struct.pack_into("<BBBBBBBB", record, 0, 1, placement.profile, placement.k, placement.m,
                     placement.tier, placement.pool, placement.unit, policy)
    struct.pack_into("<QQQ", record, 8, length, clen, ctime)
    record[32] = placement.format
    record[33] = placement.l
    for index, handle in enumerate(handles):
        struct.pack_into("<Q", record, 64 + 8 * index, handle)
    for index, crc in enumerate(crcs):
        struct.pack_into("<I", record, 224 + 4 * index, crc)
    return bytes(record)


def pack_cq(cmd_id, status, phase, sq_index, queue, placement, clen, length):
    entry = bytearray(CQE_BYTES)
    struct.pack_into("<HBBHB", entry, 0, cmd_id, status, phase, sq_index, queue)
    if placement is not None:
        struct.pack_into("<BBBBI", entry, 8, placement.tier, placement.profile, placement.unit,
                         placement.pool, clen)
        struct.pack_into("<BB", entry, 16, placement.k, placement.m)
    struct.pack_into("<I", entry, 24, length & MASK32)
    return bytes(entry)


class DmaError(Exception):
    pass


class Device:
    def __init__(self, memory=None):
        self.mem = memory if memory is not None else Memory()
        self.enable = False
        self.msi_error = False
        self.clock = 0
        self.clock_stage = 0
        self.clock_capture = 0
        self.clk_inc = 0
        self.queues = [Queue() for _ in range(64)]
        self.policies = [Policy() for _ in range(64)]
        self.pools = [Pool() for _ in range(16)]
        self.profiles = [Profile() for _ in range(8)]
        self.returned = set()
        self.holding = None
        self.wrr_queue = 0
        self.wrr_taken = 0
        self.fetch_order = []
        self.completions = []
        self.checked = {}

    # expected memory
    def _mark(self, address, count, on):
        end = address + count
        while address < end:
            line = address // 64 * 64
            top = min(end, line + 64)
            bits = ((1 << (top - address)) - 1) << (address - line)
            value = self.checked.get(line, 0)
            self.checked[line] = (value | bits) if on else (value & ~bits)
            address = top

    def expect_write(self, address, data):
        self.mem.write(address, data)
        self._mark(address, len(data), True)

    def expect_keep(self, address, count):
        self._mark(address, count, True)

    def expect_unknown(self, address, count):
        self._mark(address, count, False)

    # registers
    def write_reg(self, address, value):
        address &= 0xFFFC
        value &= MASK32
        if address < 0x100:
            return self._write_global(address, value)
        if 0x1000 <= address < 0x2000:
            return self._write_queue(self.queues[(address - 0x1000) >> 6], address & 0x3F, value)
        if 0x2000 <= address < 0x3000:
            return self._write_policy(self.policies[(address - 0x2000) >> 6], address & 0x3F,
                                      value)
        if 0x3000 <= address < 0x3400:
            return self._write_pool(self.pools[(address - 0x3000) >> 6], address & 0x3F, value)
        if 0x4000 <= address < 0x4800:
            return self._write_profile(self.profiles[(address - 0x4000) >> 8], address & 0xFF,
                                       value)
        return RESP_SLVERR

    def _write_global(self, offset, value):
        if offset == 0x004:
            self.enable = bool(value & 1)
        elif offset == 0x008:
            if value & 1:
                self.msi_error = False
        elif offset == 0x010:
            self.clock_stage = value
        elif offset == 0x014:
            self.clock = (value << 32) | self.clock_stage
        elif offset == 0x018:
            self.clk_inc = value
        else:
            return RESP_SLVERR
        return RESP_OKAY

    def _write_queue(self, queue, offset, value):
        busy = queue.enable
        if offset in (0x00, 0x04, 0x08, 0x0C, 0x10) and busy:
            return RESP_SLVERR
        if offset == 0x00:
            queue.sq = (queue.sq & ~MASK32) | (value & ~0x3F)
        elif offset == 0x04:
            queue.sq = (queue.sq & MASK32) | (value << 32)
        elif offset == 0x08:
            queue.cq = (queue.cq & ~MASK32) | (value & ~0x1F)
        elif offset == 0x0C:
            queue.cq = (queue.cq & MASK32) | (value << 32)
        elif offset == 0x10:
            if not 2 <= value <= 12:
                return RESP_SLVERR
            queue.size = value
            queue.sq_tail = queue.sq_head = queue.cq_head = queue.cq_tail = 0
            queue.phase = 1
        elif offset == 0x14:
            queue.enable = bool(value & 1)
            queue.drain = bool(value & 2)
            queue.weight = (value >> 8) & 0xFF
        elif offset in (0x18, 0x20):
            if value >= queue.entries:
                return RESP_SLVERR
            if offset == 0x18:
                queue.sq_tail = value
            else:
                queue.cq_head = value
        elif offset == 0x28:
            queue.msi_lo = value
        elif offset == 0x2C:
            queue.msi_hi = value
        elif offset == 0x30:
            queue.msi_data = value
        elif offset == 0x34:
            queue.coal = value
        elif offset == 0x38:
            if value & 1:
                queue.ring_error = False
        else:
            return RESP_SLVERR
        return RESP_OKAY

    def _write_policy(self, policy, offset, value):
        if offset < 0x20:
            index, high = divmod(offset, 8)
            old = policy.thresholds[index]
            if high:
                policy.thresholds[index] = (old & MASK32) | (value << 32)
            else:
                policy.thresholds[index] = (old & ~MASK32) | value
        elif offset < 0x30:
            policy.tiers[(offset - 0x20) // 4] = TierEntry.decode(value)
        elif offset == 0x30:
            policy.small = value
        elif offset == 0x34:
            policy.repl = value & 0x7
        elif offset == 0x38:
            policy.valid = bool(value & 1)
        else:
            return RESP_SLVERR
        return RESP_OKAY

    def _write_pool(self, pool, offset, value):
        if offset in (0x00, 0x04, 0x08) and pool.enabled:
            return RESP_SLVERR
        if offset == 0x00:
            pool.ring = (pool.ring & ~MASK32) | (value & ~0x3F)
        elif offset == 0x04:
            pool.ring = (pool.ring & MASK32) | (value << 32)
        elif offset == 0x08:
            if not 3 <= value <= 16:
                return RESP_SLVERR
            pool.size = value
            pool.prod = pool.cons = 0
        elif offset == 0x0C:
            if value >= 1 << pool.size:
                return RESP_SLVERR
            pool.prod = value
        elif offset == 0x14:
            pool.bufsize = value
        elif offset == 0x1C:
            pool.enabled = bool(value & 1)
            if value & 2:
                pool.failed = False
                pool.store.clear()
        else:
            return RESP_SLVERR
        return RESP_OKAY

    def _write_profile(self, profile, offset, value):
        if offset == 0x00:
            profile.k = value & 0x1F
            profile.m = (value >> 8) & 0x7
            profile.l = (value >> 16) & 0x7
        elif 0x40 <= offset < 0x80:
            row, column = divmod(offset - 0x40, 16)
            for byte in range(4):
                profile.coef[row][column + byte] = (value >> (8 * byte)) & 0xFF
        else:
            return RESP_SLVERR
        return RESP_OKAY

    def read_reg(self, address):
        """Value of a register once the block is quiet, or None where it is not modelled."""
        address &= 0xFFFC
        if address == 0x000:
            return VERSION
        if address == 0x004:
            return int(self.enable)
        if address == 0x008:
            return int(self.msi_error) | 2
        if address == 0x00C:
            return 0
        if 0x1000 <= address < 0x2000:
            queue = self.queues[(address - 0x1000) >> 6]
            offset = address & 0x3F
            if offset == 0x1C:
                return queue.sq_head
            if offset == 0x24:
                return queue.cq_tail
            if offset == 0x38:
                drained = 4 if queue.drain or not queue.enable else 0
                return int(queue.ring_error) | 2 | drained | (queue.lost << 16)
        if 0x3000 <= address < 0x3400:
            pool = self.pools[(address - 0x3000) >> 6]
            offset = address & 0x3F
            if offset == 0x10:
                return pool.cons
            if offset == 0x18:
                return int(pool.failed) | (min(len(pool.store), 127) << 8)
        if 0x4000 <= address < 0x4800:
            profile = self.profiles[(address - 0x4000) >> 8]
            offset = address & 0xFF
            if offset == 0x00:
                return profile.k | profile.m << 8 | profile.l << 16
            if 0x40 <= offset < 0x80:
                row, column = divmod(offset - 0x40, 16)
                return int.from_bytes(bytes(profile.coef[row][column:column + 4]), "little")
        return None

    # buffers of failed jobs
    def give_back(self, index, handles):
        """Returns a failed job's buffers to the store of pool index, or keeps them with the job
        while returns are held."""
        self.returned.add(index)
        if self.holding is None:
            self.pools[index].give_back(handles)
        else:
            self.holding.append((index, handles))

    def hold_returns(self):
        """Failed jobs keep their buffers until release_returns, as jobs do whose aborts come
        after every later admission of the run."""
        self.holding = []

    def release_returns(self):
        """The held buffers reach their stores in job order, behind the ring entries that refill
        has read meanwhile."""
        held, self.holding = self.holding or [], None
        for index, handles in held:
            self.pools[index].refill(self.mem)
            self.pools[index].give_back(handles)

    # fetch
    def _fetchable(self, queue):
        return (self.enable and queue.enable and not queue.drain and not queue.ring_error
                and queue.pending() and queue.cq_free())

    def _next_queue(self):
        current = self.queues[self.wrr_queue]
        if self._fetchable(current) and self.wrr_taken < max(current.weight, 1):
            return self.wrr_queue
        for step in range(1, 65):
            index = (self.wrr_queue + step) % 64
            if self._fetchable(self.queues[index]):
                self.wrr_queue = index
                self.wrr_taken = 0
                return index
        return None

    def run(self):
        """Fetch and execute every command the rings allow."""
        while True:
            index = self._next_queue()
            if index is None:
                return
            self.wrr_taken += 1
            queue = self.queues[index]
            slot = queue.sq_head
            self.fetch_order.append((index, slot))
            address = queue.sq + SQE_BYTES * slot
            queue.sq_head = (slot + 1) % queue.entries
            if self.mem.error(address, SQE_BYTES, "r"):
                self._lose(queue, slot)
                continue
            command = Command.unpack(self.mem.read(address, SQE_BYTES))
            self._execute(index, queue, slot, command)

    def _lose(self, queue, sq_index):
        if not queue.ring_error:
            queue.lost = sq_index
        queue.ring_error = True

    # commands
    def _decode(self, command):
        if command.opcode in (OP_GET, OP_SCRUB, OP_MIGRATE):
            if command.sglcnt == 0 or command.sglcnt > 0xFFFF or command.record % 64:
                return tiers.ST_INVALID
            return tiers.ST_OK
        if command.opcode != OP_PUT:
            return tiers.ST_INVALID
        if command.length == 0 or command.length > MASK32:
            return tiers.ST_INVALID
        if command.sglcnt == 0 or command.sglcnt > 0xFFFF or command.record % 64:
            return tiers.ST_INVALID
        return tiers.ST_OK

    def _gather(self, command):
        """Source bytes through the list; a short or failing list raises DmaError."""
        data = bytearray()
        for index in range(command.sglcnt):
            if len(data) >= command.length:
                break
            entry = command.sgl + SGLE_BYTES * index
            if self.mem.error(entry, SGLE_BYTES, "r"):
                raise DmaError("list fetch")
            address, length = struct.unpack("<QI", self.mem.read(entry, 12))
            take = min(length, command.length - len(data))
            if self.mem.error(address, take, "r"):
                raise DmaError("source read")
            data += self.mem.read(address, take)
        if len(data) < command.length:
            raise DmaError("short list")
        return bytes(data)

    def _execute(self, index, queue, slot, command):
        status = self._decode(command)
        placement = None
        done = Completion(index, slot, slot, status, 0, b"", 0, True)
        done.record = command.record
        done.opcode = command.opcode
        if command.opcode in (OP_GET, OP_SCRUB, OP_MIGRATE):
            if status == tiers.ST_OK:
                self._read(command, done)
            else:
                done.status = status
            self._complete(queue, done, command, None)
            return
        if status == tiers.ST_OK:
            policy = self.policies[command.policy & 0x3F]
            placement = tiers.place(policy, self.profiles, self.pools, command.length,
                                    self.clock, command.ctime)
            if placement.margin < AGE_MARGIN:
                raise ValueError(f"age within {placement.margin} ns of a tier threshold")
            status = placement.status
            done.tried = placement.pool
            if status != tiers.ST_OK:
                placement = None
        done.placement = placement
        if status == tiers.ST_OK:
            status = self._put(command, placement, done)
        done.status = status
        self._complete(queue, done, command, placement)

    def _put(self, command, placement, done):
        pool = self.pools[placement.pool]
        handles = pool.take(self.mem, placement.k + placement.m)
        done.handles = handles
        unit = UNIT_BYTES[placement.unit]
        stage = "list"
        try:
            data = self._gather(command)
            stage = "shard"
            done.source = data
            obj = compress_object(data)
            if placement.format:
                obj = archive.encode_object(obj)
            profile = self.profiles[placement.profile]
            done.coef = profile.matrix()
            shards, crcs = encode(obj, placement.k, placement.m, unit, done.coef)
            done.clen, done.crcs, done.obj = len(obj), crcs, obj
            for handle, shard in zip(handles, shards):
                if shard and self.mem.error(handle, len(shard), "w"):
                    raise DmaError("shard write")
            for handle, shard in zip(handles, shards):
                self.expect_write(handle, shard)
            stage = "record"
            record = pack_record(command.policy & 0x3F, placement, command.length, len(obj),
                                 command.ctime, handles, crcs)
            if self.mem.error(command.record, REC_BYTES, "w"):
                raise DmaError("record write")
            self.expect_write(command.record, record)
        except DmaError as error:
            done.note = str(error)
            if stage == "list":
                self.expect_keep(command.record, REC_BYTES)
            else:
                self.expect_unknown(command.record, REC_BYTES)
            for handle, shard in zip(handles, shards if stage != "list" else []):
                if stage == "shard":
                    self.expect_unknown(handle, len(shard))
            self.give_back(placement.pool, handles)
            return tiers.ST_DMA_ERROR
        return tiers.ST_OK

    def _read(self, command, done):
        """GET, SCRUB or MIGRATE through the read-path model."""
        run = {OP_GET: readpath.get, OP_SCRUB: readpath.scrub, OP_MIGRATE: readpath.migrate}
        outcome = run[command.opcode](self, command)
        done.status, done.note = outcome.status, outcome.note
        done.erased, done.source = outcome.erased, outcome.data
        record = outcome.record
        if command.opcode == OP_MIGRATE:
            self._migrated(outcome, done)
            return
        if record is not None and outcome.status != tiers.ST_INVALID:
            done.placement = Placement(tiers.ST_OK, record.tier, record.profile, record.unit,
                                       record.pool, record.k, record.m)
            done.clen, done.length = record.clen, record.length
            done.result = outcome.result

    def _migrated(self, outcome, done):
        record, placement = outcome.record, outcome.placement
        if placement is not None:
            done.tried = placement.pool
            if placement.margin < AGE_MARGIN:
                raise ValueError(f"age within {placement.margin} ns of a tier threshold")
        if outcome.status == tiers.ST_OK:
            done.placement = placement
            done.handles, done.crcs = outcome.handles, outcome.crcs
            done.result = outcome.result
        elif outcome.status == tiers.ST_UNCHANGED:
            done.placement = Placement(tiers.ST_OK, record.tier, record.profile, record.unit,
                                       record.pool, record.k, record.m)
        if done.placement is not None:
            done.clen, done.length = record.clen, record.length
        if outcome.status == tiers.ST_OK:
            done.clen = outcome.clen

    def _read_cq(self, queue, done, command):
        """Entry and byte mask of a GET, SCRUB or MIGRATE completion."""
        entry = bytearray(pack_cq(command.cmd_id, done.status, queue.phase, done.sq_index,
                                  done.queue, None, 0, 0))
        mask = CQ_MASK_BASE & ~CQ_MASK_LEN
        admission = (tiers.ST_INVALID, tiers.ST_TOO_LARGE, tiers.ST_POOL_ERROR,
                     tiers.ST_NO_BUFFER)
        if done.status in admission:
            mask |= CQ_MASK_PLACED | CQ_MASK_CLEN | CQ_MASK_RESULT
        elif command.opcode == OP_MIGRATE and done.placement is None:
            pass
        elif done.placement is not None:
            p = done.placement
            struct.pack_into("<BBBBIQI", entry, 8, p.tier, p.profile, p.unit, p.pool, done.clen,
                             done.result or 0, done.length & MASK32)
            mask |= CQ_MASK_PLACED | CQ_MASK_LEN
            if done.status != tiers.ST_DMA_ERROR:
                mask |= CQ_MASK_CLEN
            if done.status != tiers.ST_DMA_ERROR and done.result is not None:
                mask |= CQ_MASK_RESULT
        return bytes(entry), mask

    def _complete(self, queue, done, command, placement):
        mask = CQ_MASK_BASE | CQ_MASK_PLACED | CQ_MASK_RESULT
        if placement is None or done.status == tiers.ST_OK:
            mask |= CQ_MASK_CLEN
        entry = pack_cq(command.cmd_id, done.status, queue.phase, done.sq_index, done.queue,
                        placement, done.clen, command.length)
        if command.opcode in (OP_GET, OP_SCRUB, OP_MIGRATE):
            entry, mask = self._read_cq(queue, done, command)
        address = queue.cq + CQE_BYTES * queue.cq_tail
        done.slot, done.address, done.entry, done.mask = queue.cq_tail, address, entry, mask
        if self.mem.error(address, CQE_BYTES, "w"):
            done.written = False
            self._lose(queue, done.sq_index)
        else:
            self.mem.write(address, entry)
            for byte in range(CQE_BYTES):
                if mask >> byte & 1:
                    self._mark(address + byte, 1, True)
        queue.cq_tail = (queue.cq_tail + 1) % queue.entries
        if queue.cq_tail == 0:
            queue.phase ^= 1
        self.completions.append(done)
