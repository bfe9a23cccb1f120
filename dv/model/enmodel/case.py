"""Builds a PUT scenario on the device model and writes its files."""

import os
import struct

from . import archive, lrc
from .block import compress_object
from .device import CQE_BYTES, REC_BYTES, SQE_BYTES, VERSION, Command, Device
from .memory import Memory
from .readpath import REPORT_BYTES, Record
from .stripe import UNIT_BYTES, cauchy, encode
from .tier import STATUS_NAMES, TierEntry

SQ_REGION = 0x0000_0000_1000_0000
FREE_REGION = 0x0000_0000_2000_0000
SGL_REGION = 0x0000_0000_3000_0000
DATA_REGION = 0x0000_0000_4000_0000
RECORD_REGION = 0x0000_0000_5000_0000
DEST_REGION = 0x0000_0000_8000_0000
BUFFER_REGION = 0x0000_0001_0000_0000
POOL_SPAN = 0x0000_0000_1000_0000
STORE_REGION = 0x0000_0002_0000_0000

CLOCK = 1_000_000_000_000
CLK_INC = 136533
NEVER = (1 << 63) - 1
RECORD_FILL = 0xA5
DEST_FILL = 0xC3
REPORT_FILL = 0x5A

RESP_OKAY = 0
RESP_SLVERR = 2


class Case:
    def __init__(self, name, text=""):
        self.name = name
        self.text = text
        self.dev = Device(Memory())
        self.image = None
        self.regs = []
        self.steps = []
        self.next = {SQ_REGION: SQ_REGION, FREE_REGION: FREE_REGION, SGL_REGION: SGL_REGION,
                     DATA_REGION: DATA_REGION, RECORD_REGION: RECORD_REGION,
                     DEST_REGION: DEST_REGION, STORE_REGION: STORE_REGION}
        self.count = [0] * 64
        self.cmd_id = 1
        self.sources = {}
        self.slow_ranges = []
        self.latencies = []
        self.bounds = []
        self.counted = []
        self.msi_queues = []
        self.busy_at_reset = []
        self.originals = {}
        self.reg(0x010, CLOCK & 0xFFFFFFFF)
        self.reg(0x014, CLOCK >> 32)
        self.reg(0x018, CLK_INC)

    # memory setup
    def alloc(self, region, size, align=64):
        address = (self.next[region] + align - 1) // align * align
        self.next[region] = address + size
        return address

    def poke(self, address, data):
        assert self.image is None, "memory is set up before the first doorbell"
        self.dev.mem.write(address, data)

    # register program
    def reg(self, address, value, resp=RESP_OKAY):
        got = self.dev.write_reg(address, value)
        assert got == resp, f"register {address:#06x} answered {got}, expected {resp}"
        if self.image is None:
            self.regs.append(("wr", address, value & 0xFFFFFFFF, resp))
        else:
            self.steps.append(("wr", address, value & 0xFFFFFFFF, resp))
            self.dev.run()

    def profile(self, index, k, m, coef=None, l=0):
        if coef is None:
            coef = lrc.lrc_matrix(k, m, l) if l else cauchy(k, m)
        self.reg(0x4000 + 0x100 * index, k | (m << 8) | (l << 16))
        for r in range(m):
            row = list(coef[r]) + [0] * (16 - len(coef[r]))
            for word in range(4):
                value = int.from_bytes(bytes(row[4 * word:4 * word + 4]), "little")
                if value:
                    self.reg(0x4000 + 0x100 * index + 0x40 + 16 * r + 4 * word, value)

    def pool(self, index, buffers, bufsize=1 << 20, size=None, enable=True, base=None,
             prod=None):
        """A free ring holding `buffers` handles of bufsize bytes, announced up to prod."""
        if size is None:
            size = max(3, (buffers + 1).bit_length())
        ring = self.alloc(FREE_REGION, 8 << size, 64)
        if base is None:
            base = BUFFER_REGION + POOL_SPAN * index
        handles = [base + i * ((bufsize + 4095) // 4096 * 4096) for i in range(buffers)]
        self.poke(ring, b"".join(struct.pack("<Q", h) for h in handles))
        page = 0x3000 + 0x40 * index
        self.reg(page + 0x00, ring & 0xFFFFFFFF)
        self.reg(page + 0x04, ring >> 32)
        self.reg(page + 0x08, size)
        self.reg(page + 0x14, bufsize)
        self.reg(page + 0x0C, (buffers if prod is None else prod) % (1 << size))
        if enable:
            self.reg(page + 0x1C, 1)
        return handles

    def policy(self, index, tiers, thresholds=(0, NEVER, NEVER, NEVER), small=0, repl=0):
        """tiers: one (pool, profile, unit) or four of them, each with an optional format."""
        if isinstance(tiers[0], int):
            tiers = [tiers] * 4
        page = 0x2000 + 0x40 * index
        for number, threshold in enumerate(thresholds):
            self.reg(page + 8 * number, threshold & 0xFFFFFFFF)
            self.reg(page + 8 * number + 4, threshold >> 32)
        for number, entry in enumerate(tiers):
            self.reg(page + 0x20 + 4 * number, TierEntry(*entry).encode())
        self.reg(page + 0x30, small)
        self.reg(page + 0x34, repl)
        self.reg(page + 0x38, 1)

    def queue(self, index, size=6, weight=1, enable=True):
        sq = self.alloc(SQ_REGION, SQE_BYTES << size, 4096)
        cq = self.alloc(SQ_REGION, CQE_BYTES << size, 4096)
        page = 0x1000 + 0x40 * index
        self.reg(page + 0x00, sq & 0xFFFFFFFF)
        self.reg(page + 0x04, sq >> 32)
        self.reg(page + 0x08, cq & 0xFFFFFFFF)
        self.reg(page + 0x0C, cq >> 32)
        self.reg(page + 0x10, size)
        if enable:
            self.reg(page + 0x14, 1 | (weight << 8))

    def start(self):
        self.reg(0x004, 1)

    # commands
    def source(self, data, segments=None, spare=0):
        """Writes data and its list; segments are (gap, length) pairs, the last one repeats."""
        data = bytes(data)
        address = self.alloc(DATA_REGION, len(data) + 8 * 4096 + 64 * len(segments or []), 4096)
        entries = []
        if segments is None:
            segments = [(0, len(data))]
        offset = 0
        cursor = address
        index = 0
        while offset < len(data):
            gap, length = segments[min(index, len(segments) - 1)]
            length = min(length, len(data) - offset)
            cursor += gap
            self.poke(cursor, data[offset:offset + length])
            entries.append((cursor, length))
            cursor += length
            offset += length
            index += 1
        for _ in range(spare):
            entries.append((cursor + 4096, 4096))
        self.next[DATA_REGION] = max(self.next[DATA_REGION], cursor + 64)
        sgl = self.alloc(SGL_REGION, 16 * len(entries), 64)
        self.poke(sgl, b"".join(struct.pack("<QII", a, n, 0) for a, n in entries))
        return sgl, len(entries)

    def record(self):
        address = self.alloc(RECORD_REGION, 512, 64)
        self.poke(address, bytes([RECORD_FILL]) * REC_BYTES)
        return address

    def put(self, queue, data, policy=0, ctime=None, segments=None, spare=0, record=None,
            length=None, opcode=1, sglcnt=None):
        sgl, count = self.source(data, segments, spare) if data else (self.alloc(SGL_REGION, 16), 0)
        if record is None:
            record = self.record()
        command = Command(opcode, policy, self.cmd_id & 0xFFFF, 0,
                          len(data) if length is None else length,
                          CLOCK - 1_000_000 if ctime is None else ctime, sgl,
                          count if sglcnt is None else sglcnt, record, 0, 0)
        self.cmd_id += 1
        return self.command(queue, command)

    def command(self, queue, command):
        q = self.dev.queues[queue]
        slot = self.count[queue] % q.entries
        self.poke(q.sq + SQE_BYTES * slot, command.pack())
        self.count[queue] += 1
        return slot

    # read path
    def destination(self, length, segments=None, spare=0, fill=True):
        """A destination list for length bytes; segments are (gap, length) pairs, the last one
        repeats. The whole area must read unchanged except where a GET writes."""
        if segments is None:
            segments = [(0, length)]
        entries = []
        cursor = 64
        offset = index = 0
        while offset < length:
            gap, size = segments[min(index, len(segments) - 1)]
            size = min(size, length - offset)
            cursor += gap
            entries.append((cursor, size))
            cursor += size
            offset += size
            index += 1
        for _ in range(spare):
            entries.append((cursor + 64, 4096))
            cursor += 4096 + 64
        end = cursor + 64
        base = self.alloc(DEST_REGION, end, 4096)
        if fill:
            self.poke(base, bytes([DEST_FILL]) * end)
        self.dev.expect_keep(base, end)
        sgl = self.alloc(SGL_REGION, 16 * len(entries), 64)
        self.poke(sgl, b"".join(struct.pack("<QII", base + a, n, 0) for a, n in entries))
        return sgl, len(entries)

    def get(self, queue, record, length, destination=None, erase=0):
        """A GET of the object at record into a destination list (sgl, count)."""
        if destination is None:
            destination = self.destination(length)
        sgl, count = destination
        command = Command(2, 0, self.cmd_id & 0xFFFF, erase, length, 0, sgl, count, record, 0, 0)
        self.cmd_id += 1
        return self.command(queue, command)

    def scrub(self, queue, record, length, capacity):
        """A SCRUB with a report buffer of capacity entries, filled so unused entries show."""
        aux = self.alloc(DEST_REGION, REPORT_BYTES * capacity + 64, 4096)
        self.poke(aux, bytes([REPORT_FILL]) * (REPORT_BYTES * capacity + 64))
        self.dev.expect_keep(aux, REPORT_BYTES * capacity + 64)
        command = Command(4, 0, self.cmd_id & 0xFFFF, 0, length, 0, 0, 1, record, aux, capacity)
        self.cmd_id += 1
        return self.command(queue, command)

    def migrate(self, queue, record, length, erase=0):
        """A MIGRATE of the object at record; returns the address where its new record goes,
        which must read unchanged unless the MIGRATE completes OK."""
        aux = self.record()
        self.dev.expect_keep(aux, REC_BYTES)
        command = Command(3, 0, self.cmd_id & 0xFFFF, erase, length, 0, 0, 1, record, aux, 0)
        self.cmd_id += 1
        self.command(queue, command)
        return aux

    def store(self, data, profile, unit, policy=0, tier=0, pool=0, ctime=None, obj=None,
              keep=True, fmt=0):
        """Places an object in memory as a PUT would, without a command, and returns its record.
        Its buffers lie in a region of their own, away from every pool, and with keep they must
        read unchanged at the end."""
        coef = self.dev.profiles[profile]
        if obj is None:
            obj = compress_object(data)
            if fmt:
                obj = archive.encode_object(obj)
        shards, crcs = encode(obj, coef.k, coef.m, UNIT_BYTES[unit], coef.matrix())
        handles = []
        for shard in shards:
            handles.append(self.alloc(STORE_REGION, max(len(shard), 1), 4096))
            self.poke(handles[-1], shard)
            if keep:
                self.dev.expect_keep(handles[-1], len(shard))
        record = Record(1, profile, coef.k, coef.m, tier, pool, unit, policy, len(data), len(obj),
                        CLOCK - 1_000_000 if ctime is None else ctime,
                        handles + [0] * (20 - len(handles)), crcs + [0] * (20 - len(crcs)), fmt,
                        coef.l)
        address = self.alloc(RECORD_REGION, 512, 64)
        self.poke(address, record.pack())
        self.dev.expect_keep(address, REC_BYTES)
        self.originals[address] = bytes(data)
        return address

    def rewrite(self, address, data):
        """Changes memory after the first doorbell: the testbench writes the changed bytes."""
        data = bytes(data)
        old = self.dev.mem.read(address, len(data))
        self.dev.mem.write(address, data)
        lines = {}
        for offset in range(len(data)):
            if data[offset] != old[offset]:
                line, byte = divmod(address + offset, 64)
                lines[line] = lines.get(line, 0) | (1 << byte)
        for line in sorted(lines):
            self.steps.append(("poke", line * 64, lines[line], self.dev.mem.read(line * 64, 64)))

    def restore(self, record_address, obj):
        """Stores obj in place of an object's compressed bytes, with shards, parity, CRCs and
        clen rewritten from the current coefficients of its profile."""
        record = Record.unpack(self.dev.mem.read(record_address, REC_BYTES))
        coef = self.dev.profiles[record.profile].matrix()
        shards, crcs = encode(obj, record.k, record.m, UNIT_BYTES[record.unit], coef)
        for handle, shard in zip(record.handles, shards):
            self.rewrite(handle, shard)
        record.clen = len(obj)
        record.crcs[:len(crcs)] = crcs
        self.rewrite(record_address, record.pack())
        return record

    def error(self, low, high, kind, resp=2):
        self.dev.mem.add_error(low // 64 * 64, (high + 63) // 64 * 64, kind, resp)

    def doorbell(self, queue, upto=None):
        """Rings the SQ tail doorbell up to `upto` commands written so far, and runs the model."""
        if self.image is None:
            self.image = self.dev.mem.copy()
        q = self.dev.queues[queue]
        count = self.count[queue] if upto is None else upto
        self.reg(0x1000 + 0x40 * queue + 0x18, count % q.entries)

    def run(self):
        if self.image is None:
            self.image = self.dev.mem.copy()
        self.dev.run()

    def wait(self, address, mask, value):
        self.steps.append(("wait", address, mask, value))

    def wait_any(self, address, mask):
        """Reads the register until a bit under mask is set."""
        self.steps.append(("any", address, mask))

    def check(self, address, mask, value):
        """Reads the register once and compares it under mask."""
        self.steps.append(("rd", address, mask, value))

    def refused(self, address, value):
        """A write the block refuses because a job in flight holds the register; the model,
        which runs every job to its end at its doorbell, does not see it."""
        assert self.image is not None, "a refused write follows a doorbell"
        self.steps.append(("wr", address, value & 0xFFFFFFFF, RESP_SLVERR))

    def idle(self, cycles):
        """Lets cycles clock cycles pass before the next step."""
        self.steps.append(("idle", cycles))

    def wait_reads(self, count):
        """Waits until the memory holds at least count read bursts in flight."""
        self.steps.append(("reads", count))

    def slow(self, low, high, extra):
        """Bursts touching [low, high) answer extra cycles late."""
        self.slow_ranges.append((low // 64 * 64, (high + 63) // 64 * 64, extra))

    def latency(self, low, high, shortest, longest=None):
        """Bursts touching [low, high) answer shortest to longest cycles after their handshake."""
        self.latencies.append((low // 64 * 64, (high + 63) // 64 * 64, shortest,
                               shortest if longest is None else longest))


    def check_head(self, queue, count):
        """Once count SQ entries of the queue have been read, reads SQ_HEAD while some of those
        reads are unanswered; it must not have passed one of them."""
        self.steps.append(("head", queue, count))

    def check_ring_error(self, queue, cycles):
        """RING_ERROR of the queue must read set within cycles of the first SQ read of the queue
        that the memory answers with an error."""
        self.steps.append(("ring", queue, cycles))

    def bound(self, queue, index, cycles):
        """The completion of SQ entry index of the queue lands within cycles of the last doorbell
        of the queue before it."""
        self.bounds.append((queue, index, cycles))

    def count_fetches(self, queue):
        """The memory must see exactly the SQ reads of the queue that the model fetches."""
        self.counted.append(queue)

    def msi(self, queue, address, data, count, time):
        """MSI registers of a queue. The case must make the time window cover every completion
        left after the last full count, so the queue sends completions / count MSIs, rounded up."""
        page = 0x1000 + 0x40 * queue
        self.reg(page + 0x28, address & 0xFFFFFFFF)
        self.reg(page + 0x2C, address >> 32)
        self.reg(page + 0x30, data)
        self.reg(page + 0x34, count | (time << 8))
        self.msi_queues.append((queue, address, data, count, time))

    def wait_cq(self, queue):
        """Waits until every completion so far of the queue is written."""
        self.run()
        q = self.dev.queues[queue]
        self.wait(0x1000 + 0x40 * queue + 0x24, 0xFFFF, q.cq_tail)

    def cq_consume(self, queue):
        q = self.dev.queues[queue]
        self.reg(0x1000 + 0x40 * queue + 0x20, q.cq_tail)

    def finish(self):
        self.run()
        for queue, address, data, count, _ in self.msi_queues:
            if any(c.queue == queue and c.written for c in self.dev.completions):
                self.dev.expect_write(address, struct.pack("<I", data))
        if not self.steps or self.steps[-1] != ("wait", 0x00C, 0x1F, 0):
            self.wait(0x00C, 0x1F, 0)

    # output
    def expected_regs(self):
        checks = [(0x000, 0xFFFFFFFF, VERSION), (0x00C, 0x1F, 0), (0x008, 0x3, 0x2)]
        for index, queue in enumerate(self.dev.queues):
            if not self.count[index]:
                continue
            page = 0x1000 + 0x40 * index
            checks.append((page + 0x38, 0xFFFF1F07, self.dev.read_reg(page + 0x38)))
            checks.append((page + 0x1C, 0xFFFF, queue.sq_head))
            checks.append((page + 0x24, 0xFFFF, queue.cq_tail))
        used = {c.tried for c in self.dev.completions if c.tried is not None}
        for index in sorted(used):
            pool = self.dev.pools[index]
            page = 0x3000 + 0x40 * index
            if index in self.dev.returned:
                checks.append((page + 0x18, 0x7F0001, int(pool.failed)))
                continue
            pool.refill(self.dev.mem)
            checks.append((page + 0x18, 0x7F7F01, self.dev.read_reg(page + 0x18)))
            checks.append((page + 0x10, 0xFFFF, pool.cons))
        return checks

    def write(self, directory):
        self.finish()
        os.makedirs(directory, exist_ok=True)
        image = self.image
        with Table(directory, "mem.txt") as out:
            for number in sorted(image.pages):
                page = image.pages[number]
                for line in range(0, 4096, 64):
                    chunk = page[line:line + 64]
                    if any(chunk):
                        write_line(out, number * 4096 + line, (1 << 64) - 1, chunk)
        with Table(directory, "regs.txt") as out:
            for _, address, value, resp in self.regs:
                out.write(f"wr {address:04x} {value:08x} {resp}\n")
        with Table(directory, "steps.txt") as out:
            for step in self.steps:
                if step[0] == "wr":
                    out.write(f"wr {step[1]:04x} {step[2]:08x} {step[3]}\n")
                elif step[0] == "reads":
                    out.write(f"reads {step[1]}\n")
                elif step[0] == "idle":
                    out.write(f"idle {step[1]}\n")
                elif step[0] == "poke":
                    value = int.from_bytes(step[3], "little")
                    out.write(f"poke {step[1]:016x} {step[2]:016x} {value:0128x}\n")
                elif step[0] == "rd":
                    out.write(f"rd {step[1]:04x} {step[2]:08x} {step[3]:08x}\n")
                elif step[0] == "any":
                    out.write(f"any {step[1]:04x} {step[2]:08x}\n")
                elif step[0] in ("head", "ring"):
                    out.write(f"{step[0]} {step[1]} {step[2]}\n")
                else:
                    out.write(f"wait {step[1]:04x} {step[2]:08x} {step[3]:08x}\n")
        with Table(directory, "errors.txt") as out:
            for low, high, kind, resp in self.dev.mem.errors:
                out.write(f"err {kind} {low:016x} {high:016x} {resp}\n")
            for low, high, extra in self.slow_ranges:
                out.write(f"slow {low:016x} {high:016x} {extra}\n")
            for low, high, shortest, longest in self.latencies:
                out.write(f"latency {low:016x} {high:016x} {shortest} {longest}\n")
        with Table(directory, "expect_msi.txt") as out:
            for queue, address, data, count, time in self.msi_queues:
                total = sum(1 for c in self.dev.completions if c.queue == queue and c.written)
                writes = (total + count - 1) // count
                out.write(f"msi {queue:02x} {address:016x} {data:08x} {count} {time} {writes}\n")
        with Table(directory, "expect_reset.txt") as out:
            for queue in self.busy_at_reset:
                out.write(f"busy {queue}\n")
        with Table(directory, "expect_queues.txt") as out:
            for queue, index, cycles in self.bounds:
                out.write(f"bound {queue} {index} {cycles}\n")
            for queue in self.counted:
                fetches = sum(1 for index, _ in self.dev.fetch_order if index == queue)
                out.write(f"fetches {queue} {fetches}\n")
        with Table(directory, "expect_mem.txt") as out:
            for line in sorted(self.dev.checked):
                mask = self.dev.checked[line]
                if mask:
                    write_line(out, line, mask, self.dev.mem.read(line, 64))
        with Table(directory, "expect_cq.txt") as out:
            for done in self.dev.completions:
                if done.written:
                    data = int.from_bytes(done.entry, "little")
                    out.write(f"cq {done.queue:02x} {done.slot:04x} {done.address:016x} "
                              f"{done.mask:08x} {data:064x}\n")
        with Table(directory, "expect_regs.txt") as out:
            for address, mask, value in self.expected_regs():
                out.write(f"rd {address:04x} {mask:08x} {value:08x}\n")
        with open(os.path.join(directory, "jobs.txt"), "w") as out:
            out.write(f"# {self.name}: {self.text}\n")
            for done in self.dev.completions:
                out.write(f"job {done.queue} {done.sq_index} {STATUS_NAMES[done.status]}")
                if done.placement:
                    p = done.placement
                    out.write(f" tier={p.tier} profile={p.profile} k={p.k} m={p.m} "
                              f"unit={p.unit} pool={p.pool}")
                if done.result is not None:
                    out.write(f" result={done.result:x}")
                out.write(f" clen={done.clen}" + (f" ({done.note})" if done.note else "") + "\n")
                if done.status == 0:
                    for index, (handle, crc) in enumerate(zip(done.handles, done.crcs)):
                        out.write(f"  shard {index} {handle:016x} {crc:08x}\n")
            for queue, slot in self.dev.fetch_order:
                out.write(f"fetch {queue} {slot}\n")
        return self.dev.completions


class Table:
    """A file the testbench reads: its last line, end N, counts the lines above it."""

    def __init__(self, directory, name):
        self.path = os.path.join(directory, name)
        self.lines = 0

    def __enter__(self):
        self.handle = open(self.path, "w")
        return self

    def write(self, text):
        self.lines += text.count("\n")
        self.handle.write(text)

    def __exit__(self, kind, value, trace):
        if kind is None:
            self.handle.write(f"end {self.lines}\n")
        self.handle.close()


def write_line(out, address, mask, data):
    value = bytes(data).ljust(64, b"\0")[::-1].hex()
    out.write(f"{address:016x} {mask:016x} {value}\n")
