en_host
=======

en_host is the block's face to software. It decodes the AXI4-Lite port, holds the global and queue
registers, forwards the policy, pool, clock and profile pages to their owners, fetches commands
from 64 submission rings, runs the 16-entry job table and writes completions and MSI messages. Its
memory traffic goes through DMA read client 0 (SQ entries) and write client 0 (CQ entries and MSI
writes). Requirements are numbered ``REQ-HOST-nnn``. The register map, the SQ and CQ entry layouts
and the ``REQ-IF`` rules are in the interface document.

The unit is split into four modules under ``rtl/en_host``:

============== ===================================================================
Module         Contents
============== ===================================================================
en_host_regs   AXI4-Lite capture, access sequencer, global and queue registers,
               forwarding, register read path
en_host_ctx    queue context memory, its clearing after reset and the arbiter of
               its read port
en_host_fetch  queue eligibility, weighted round robin, SQ fetch commands, entry
               decode and checks, entry store, admission queues, read credits
en_host_cpl    job table, job ends and buffer release, CQ entry writer, MSI
               coalescing, ring errors, per-queue counters
en_host        wiring of the four
============== ===================================================================

Parameters
----------

========= ======= ==================================================================
Name      Default Meaning
========= ======= ==================================================================
QUEUES    64      number of ring pairs, a multiple of 8, with queue pages above it
                  unmapped
CREDITS   4       read credits of client 0, which en_dma must use as the start count of
                  client 0. Every beat is taken at once and its credit returned in the
                  next cycle, so the value sets no queue depth
SLOTS     16      usable job slots, and the entries of the entry store, the order FIFO
                  and each admission queue. Lower values are for proofs only
========= ======= ==================================================================

Ports
-----

Every stream follows the valid/ready rules of the architecture document. Pulses have no ready.

AXI4-Lite
~~~~~~~~~

The ``s_axil_*`` ports are those of the interface document. ``awprot``, ``arprot`` and address bits
1:0 are ignored.

Register forwarding
~~~~~~~~~~~~~~~~~~~

=============== ===== ====== =====================================================
Port            Dir   Width  Description
=============== ===== ====== =====================================================
treg_valid      out   1      request pulse to en_tier (0x0010 - 0x001B, 0x2000 -
                             0x33FF)
treg_write      out   1      the request is a write
treg_addr       out   16     byte address, bits 1:0 zero
treg_wdata      out   32     write data
treg_done       in    1      response pulse
treg_rdata      in    32     read data, valid with done
treg_err        in    1      the owner refuses the access (SLVERR)
creg_*          ...   ...    the same toward en_rs (0x4000 - 0x47FF)
=============== ===== ====== =====================================================

Job streams
~~~~~~~~~~~

=============== ===== ====== =====================================================
Port            Dir   Width  Description
=============== ===== ====== =====================================================
job_start_valid out   1      pulse when a job slot is taken
job_start_job   out   4      the slot
adm_*           out          ``adm`` stream to en_tier: valid, ready (in), job,
                             queue, len, ctime, policy, sgl, sglcnt, rec
tcpl_*          in           ``tcpl`` stream from en_tier: valid, ready (out), job,
                             status
scpl_*          in           ``scpl`` stream from en_stripe: valid, ready (out),
                             job, tier, profile, unit, pool, k, m, clen
gadm_*          out          ``gadm`` stream to en_get: valid, ready (in), job,
                             queue, op, rec, sgl, sglcnt, erase, aux, auxlen
gcpl_*          in           ``gcpl`` stream from en_get: valid, ready (out),
                             job, status, tier, profile, unit, pool, clen, len,
                             result, rel
hprof_busy      out   8      every profile is in use, from the commit of an SQ
                             fetch until its entry is dropped or has left the
                             ``gadm`` queue, ORed into the profile busy vector
                             of en_rs
job_busy        in    16     en_dma has a command or burst of the job in flight
job_err         in    16     the job had a DMA error
jrel_valid      out   1      release pulse to en_tier
jrel_job        out   4      the released job
jrel_abort      out   1      return the buffers to the pool instead of releasing
=============== ===== ====== =====================================================

Archive coder activity
~~~~~~~~~~~~~~~~~~~~~~

=============== ===== ====== =====================================================
Port            Dir   Width  Description
=============== ===== ====== =====================================================
hfc_busy        in    4      ``busy`` of en_hfc, read as ARC_BUSY bits 3:0
hfd_busy        in    3      ``hfd_busy`` of en_get (``busy`` of en_hfd), read as
                             ARC_BUSY bits 6:4
=============== ===== ====== =====================================================

DMA clients
~~~~~~~~~~~

=============== ===== ====== =====================================================
Port            Dir   Width  Description
=============== ===== ====== =====================================================
rd_cmd_valid    out   1      SQ fetch command
rd_cmd_ready    in    1
rd_cmd_addr     out   64     address of one SQ entry
rd_cmd_len      out   24     always 64
rd_cmd_job      out   4      always 0
rd_cmd_tagged   out   1      always 0, ring traffic belongs to no job
rd_cmd_eop      out   1      always 1
rd_dat_valid    in    1      beat pulse, one per command
rd_dat_data     in    512    the SQ entry
rd_dat_bytes    in    7      ignored
rd_dat_eop      in    1      ignored
rd_dat_err      in    1      the entry could not be read
rd_credit       out   1      one beat taken, in the cycle after the beat
wr_cmd_valid    out   1      CQ entry or MSI write command
wr_cmd_ready    in    1
wr_cmd_addr     out   64     CQ slot address or MSI address
wr_cmd_len      out   13     32 for a CQ entry, 4 for an MSI
wr_cmd_job      out   4      always 0
wr_cmd_tagged   out   1      always 0
wr_dat_valid    out   1      the one data word of the command
wr_dat_ready    in    1
wr_dat_data     out   256    CQ entry, or MSI_DATA in bits 31:0
wr_dat_last     out   1      always 1
wr_done_valid   in    1      completion pulse, in command order
wr_done_err     in    1      the write failed
=============== ===== ====== =====================================================

Register access
---------------

AW and W are captured in holding registers in either order and AR in a third. An access sequencer
takes one access at a time, a complete write before a pending read, so a write and a read that
arrive together are applied write first. A local access takes four cycles from capture to response
when the context memory is free. The first cycle after capture decodes the address. The second
selects the addressed queue's registers and status into a staging register and reads the queue's
context word. A queue access stays in this cycle until the context read port is granted to it.
The third selects the register within the page, checks the write and applies it, and the response
is registered at its end. A write to a field held in the context memory writes back the word read
in the second cycle with that field replaced. Only the register path writes the memory, and it
handles one access at a time, so nothing can change the word in between. A new write is not
captured until the previous B response has been taken, and the same holds for reads, so a read
held by a low ``rready`` keeps the next read in AR.

The ready outputs are gated with the synchronized reset, so they are low during reset and high in
the first cycle after it.

Accesses to the clock registers and the policy and pool pages are forwarded to en_tier, and the
profile pages to en_rs. The request pulse leaves one cycle after decode and the AXI4-Lite response
is given in the cycle after the done pulse, with SLVERR when the owner reports an error. A write
with a strobe other than 4'hF is refused locally and never forwarded.

A write to SIZE resets SQ_TAIL, SQ_HEAD, the fetch pointer, CQ_HEAD and CQ_TAIL to zero and the
phase to 1, so a queue can be reprogrammed after a ring error. SIZE and the ring bases are refused
while the queue is enabled, has a job in flight or has a fetch in flight (see Status). A fetch
holds its job slot until its entry has returned, so no beat of the former ring can arrive after an
accepted SIZE write, move SQ_HEAD of the new ring or start a job with an old entry.

- REQ-HOST-001: after reset every global and queue register reads its reset value, and every
  writable field reads back what was written, with the low address bits of SQ_LO (5:0), CQ_LO (4:0)
  and MSI_LO (1:0) reading as zero.
- REQ-HOST-002: the following are refused with SLVERR and change nothing: a read or write of an
  unmapped address (reads return zero), a write to VERSION, JOBS, ARC_BUSY, SQ_HEAD or CQ_TAIL, a
  write with a strobe other than 4'hF, a write that REQ-IF-033 or REQ-IF-034 refuses, and a SIZE
  value outside 2 to 12.
- REQ-HOST-003: an access to a forwarded range produces exactly one request pulse with the access's
  address, direction and data, no second request is issued before the done pulse, and the response
  carries the owner's read data and error.
- REQ-HOST-004: a write to SIZE that is accepted sets SQ_TAIL, SQ_HEAD, CQ_HEAD and CQ_TAIL to zero,
  and the next CQ entry of the queue is written at index 0 with phase 1.
- REQ-HOST-005: a write and a read presented in the same cycle are both served, and the read returns
  the written value when both name the same register. An access presented in the first cycle after
  reset is accepted in that cycle. Reads presented back to back, with ``rready`` low for any number
  of cycles, are each answered exactly once, in order and with their own data.
- REQ-HOST-026: a write to SIZE, SQ_LO, SQ_HI, CQ_LO or CQ_HI is refused with SLVERR and changes
  nothing while a fetch of the queue is in flight, from the cycle after its commit until its entry
  has returned, as well as in the cases of REQ-IF-033. After an accepted SIZE write, SQ_HEAD moves
  only for entries of the new ring.

Context memory
~~~~~~~~~~~~~~

The queue fields that are read for one queue at a time are held in a 1R1W memory of one 235-bit
word per queue, placed through ``en_ram_1r1w`` (four ``fakeregfile_64x64`` macros at 64 queues).

========= ======= =============================================== ==========================
Bits      Field   Register                                        Read by
========= ======= =============================================== ==========================
57:0      sq_base SQ_LO/HI, in 64-byte units                      fetch commit
116:58    cq_base CQ_LO/HI, in 32-byte units                      CQ writer
178:117   msi     MSI_LO/HI, in 4-byte units                      MSI writer
210:179   data    MSI_DATA                                        MSI writer
234:211   time    COAL bits 31:8                                  CQ writer
========= ======= =============================================== ==========================

The memory has no reset, so a sweep writes zero to every word in the first QUEUES cycles after
reset. Queue register accesses wait in decode until the sweep has ended, so every field reads its
reset value. The read port is granted to one reader a cycle in the order fetch commit, completion
writer, register path. A read of the word written in the same cycle is undefined in the macro, so
a register write holds off the fetch and writer reads of its own queue for that cycle. A fetch
commit that loses the read is dropped and arbitrated again, and the writer waits in its load
state. The fetch and the writer read at most once in seven and once in four cycles, so a register
read is granted within eight cycles.

Status
~~~~~~

A queue is pending when the global ENABLE and its own ENABLE are set, DRAIN and RING_ERROR are clear
and its fetch pointer differs from SQ_TAIL. It has a fetch in flight while its fetch pointer differs
from SQ_HEAD, which is from the cycle after a commit until the entry has returned. A fetch holds a
job slot for that whole time, but the slot reaches the queue's job count two cycles and JOBS three
cycles after the commit, so the status below also looks at the fetches in flight.

======================== ===================================================================
Field                    Value
======================== ===================================================================
global STATUS.IDLE       no job or fetch in flight and no queue pending
global JOBS              number of occupied job slots
global ARC_BUSY          ``hfd_busy`` and ``hfc_busy`` as registered in en_host_regs
queue STATUS.IDLE        no job or fetch of the queue in flight and the queue not pending
queue STATUS.DRAINED     DRAIN set or ENABLE clear, and no job or fetch of the queue in flight
queue STATUS jobs        jobs of the queue from slot allocation until the slot is freed
queue STATUS lost index  SQ index of the first lost completion, kept until the next error
======================== ===================================================================

The activity vectors come from en_hfc and en_get, which can be placed far from en_host, so
en_host_regs registers them once at its input and the read multiplexer starts from that register.
A read of ARC_BUSY therefore returns the vectors of the cycle before its decode cycle.

Fetch
-----

Each queue has a fetch pointer beside SQ_HEAD. The fetch pointer is the SQ index of the next entry
to fetch and moves at the commit of a fetch. SQ_HEAD moves when the entry has returned, so the
entries from SQ_HEAD up to the fetch pointer are being read, and software may write an entry again
once SQ_HEAD has passed it.

Every cycle a pending queue whose CQ has room requests service. CQ room means that the entries
written and not yet consumed, plus the entries reserved for the queue's jobs whose CQ entry is not
yet issued, leave at least one more entry below 2^SIZE - 1. The room flag is two register stages
behind the ring indices.

The arbiter runs in two stages. The first finds, in each group of eight queues, the lowest
requester and the lowest requester above the current queue. The second keeps the current queue
while it requests and has taken fewer than WEIGHT entries in a row (0 counts as 1), and otherwise
grants the first requester after it in index order, wrapping at the end. A grant is made only when a
job slot is free and the command FIFO is empty. The granted queue's indices and flags are then
registered and its SQ base is read from the context memory, and the commit stage checks the queue
again, takes the lowest free slot and advances the fetch pointer. The SQ base and the fetch pointer
are registered at the commit, and the entry's address is added and pushed as a read command in the
next cycle, so the addition starts from flops. Because the arbiter sees its own commit only after
the room flag has been recomputed, a grant is followed by six idle arbitration cycles, so one entry
is fetched every seven cycles at most.

Every fetch holds its job slot from the commit, so at most SLOTS fetches are outstanding and at
most SLOTS entries wait for admission. Entries come back in command order, so an order FIFO of
SLOTS entries gives the slot, the queue and the next SQ index of each beat. The beat is registered
and checked in the next cycle. In that cycle it sets SQ_HEAD of its queue to the index from the
order FIFO, writes its entry into the entry store at its slot and, when it passes its checks,
pushes the slot number into the admission queue of its stream. The credit of every beat is
returned in the cycle after the beat, whatever becomes of its entry. en_dma therefore never holds
an SQ beat for want of room in en_host, and entries waiting for en_tier and entries waiting for
en_get share only the job slots.

The entry store has one entry per slot and is written only by the returning beat of the slot. A
PUT keeps its len, ctime, policy, list, sglcnt and record address there, and a GET, MIGRATE or SCRUB
its opcode, record, list, sglcnt, erase mask, aux and auxlen. A good PUT is passed to en_tier on
``adm`` and a good GET, MIGRATE or SCRUB to en_get on ``gadm``. Each stream has a FIFO of SLOTS
slot numbers, which cannot fill, and its fields are those of the store entry named by the slot at
the head of its FIFO.

The checks made here depend on the opcode. Every entry needs a record address that is 64-byte
aligned and one of the four opcodes. The other checks are listed below.

======= ====================================================================
Opcode  Completes INVALID when
======= ====================================================================
PUT     len is 0 or above 2^32 - 1, or sglcnt is 0 or above 65535
GET     sglcnt is 0 or above 65535
MIGRATE aux, where the new record is written, is not 64-byte aligned
SCRUB   aux, the report buffer of 16-byte entries, is not 16-byte aligned
======= ====================================================================

Policy checks need the policy registers and are made by en_tier, which completes such entries
through ``tcpl``.

- REQ-HOST-006: every fetch is one read command of 64 bytes at SQ base + 64 * i, with i the fetch
  pointer of the queue, untagged with eop set, and the unit returns exactly one credit for every
  beat, in the cycle after the beat.
- REQ-HOST-007: with all queues enabled at once, the sequence of fetched queues equals that of the
  reference arbiter: the current queue keeps its turn for up to WEIGHT consecutive entries while it
  has entries, then the next queue in index order with entries takes its turn.
- REQ-HOST-008: ``job_start`` pulses once for every taken slot, never for a slot in use, and every
  admission carries the entry's len (bits 31:0), ctime, policy, sgl, sglcnt and record address, the
  slot and the queue.
- REQ-HOST-009: an entry that is malformed as above completes INVALID with its cmd_id, sq_index
  and queue, and produces no admission and no memory access other than its own fetch. Its CQ len is
  not defined. A
  well-formed GET, MIGRATE or SCRUB is admitted on ``gadm`` with the fields of its entry and never
  on ``adm``.
- REQ-HOST-023: every beat on ``rd_dat`` is taken in the cycle it is presented and its credit
  returned in the next, whatever ``adm`` and ``gadm`` hold. Entries waiting on one stream therefore
  never delay the return or the admission of entries of the other stream, and delay their fetch
  only by the job slots they hold.
- REQ-HOST-025: SQ_HEAD of a queue advances by one, modulo the ring size, two cycles after each
  beat of the queue is presented on ``rd_dat``, and otherwise changes only at a SIZE write. An entry
  that software writes again once SQ_HEAD has passed it is never read for an earlier command, so
  every command completes once with its own cmd_id.

Until en_get has read the record of a GET, MIGRATE or SCRUB, the profile of the job is not
known. ``hprof_busy`` therefore marks every profile in use from the commit of any fetch, whose
opcode is not yet known, until the entry is dropped, fails its checks or has been taken from the
``gadm`` queue, when en_get marks the job as using every profile until its record names one.
``hprof_busy`` is registered and rises in the cycle after the commit.

- REQ-HOST-021: from the cycle after an SQ fetch is committed, ``hprof_busy`` is all ones until
  the entry has been taken on ``gadm``, or has failed its fetch or checks, or has entered the
  ``adm`` queue, so a coefficient write between the fetch of a GET and its intake by en_get is
  refused (REQ-IF-060).

The vector covers the CFG register of a profile as well as its coefficients, because en_rs refuses
every write to the page of a busy profile. For a locally repairable profile this keeps l and the
row supports fixed from the fetch to the record check, which compares l, and on to the repair plan,
which reads the supports. The result of ``gcpl`` is written whole, so the survivor set that a GET
reports in result bits 51:32 reaches the CQ entry like the erasure set.

- REQ-HOST-022: a CFG write, including one that changes only l, to any profile from the cycle
  after an SQ fetch is committed until the entry has been taken on ``gadm``, has failed its fetch
  or checks, or has entered the ``adm`` queue is refused with SLVERR and changes nothing
  (REQ-IF-062).

Jobs and completions
--------------------

A slot goes through the states below. Its CQ entry is reserved from allocation until it is
issued, so a completion never waits for CQ space.

========= ===========================================================================
State     Left when
========= ===========================================================================
FREE      the commit stage takes the slot
FETCH     the entry returns: INVALID and fetch errors go to READY, a PUT to RUN
RUN       ``tcpl`` (status from en_tier) goes to READY, ``scpl`` or ``gcpl`` to
          IDLEWAIT
IDLEWAIT  ``job_busy`` of the job is low. After ``scpl``, ``jrel`` is pulsed with
          abort = ``job_err`` and the status becomes OK or DMA_ERROR. After
          ``gcpl``, the status is that of ``gcpl``, and ``jrel`` is pulsed with
          abort = (status != OK) only when rel is set
READY     the writer issues the CQ entry (ISSUED) or drops it (FREE)
ISSUED    ``wr_done`` of the entry arrives, which frees the slot
========= ===========================================================================

Each slot holds a 16-bit vector of the older slots of its queue that have not issued their CQ
entry. A READY slot with an empty vector is the oldest of its queue and may be written. A
round-robin arbiter picks one such slot. The writer loads the slot's fields and reads the context
word of the slot's queue in the same cycle, waiting there until the read is granted. It then takes
the CQ base, CQ_TAIL and phase, forms the address and the entry, and presents the command and the
data word together. In the cycle after both are taken, the slot becomes ISSUED, CQ_TAIL advances,
the phase flips on a wrap to 0 and the slot's bit is cleared in the other vectors, so the next
entry of the queue can follow before the first has its B response. The write ready thus reaches
only the writer's own state, and the arbiter and the fetch error search skip the slot in that
cycle. A CQ entry costs five cycles of the writer when its context read is granted at once, and an
MSI costs four.

The tier, profile, unit, pool, k, m and clen fields are those of ``scpl``, and zero for jobs that
end through ``tcpl`` or are INVALID. Byte 16 holds k and byte 17 holds m. A job that ends through
``gcpl`` takes tier, profile, unit, pool, clen, len and the 64-bit result from it.

- REQ-HOST-010: the CQ entries of a queue are written in SQ order at CQ base + 32 * CQ_TAIL, with
  the fields of the interface document and the phase starting at 1 and flipping when CQ_TAIL wraps
  to 0, whatever the order in which the jobs end.
- REQ-HOST-011: a job that ends through ``scpl`` produces exactly one ``jrel``, when ``job_busy`` of
  the job is low, with abort equal to ``job_err``, and completes OK or DMA_ERROR accordingly. A job
  that ends through ``tcpl`` produces no ``jrel`` and completes with the status of ``tcpl``.
- REQ-HOST-019: a job that ends through ``gcpl`` writes its CQ entry only once ``job_busy`` of the
  job is low, with the status, tier, profile, unit, pool, clen, len and result of ``gcpl``. It
  produces exactly one ``jrel`` with abort = (status != OK) when rel is set, and none otherwise.
- REQ-HOST-012: a queue is not fetched while its CQ has no room for one more entry beyond its
  reserved ones, and no queue is fetched while all job slots are taken. Both resume when room or a
  slot appears.
- REQ-HOST-013: with DRAIN set or ENABLE cleared, a queue fetches no more entries, its jobs in
  flight complete, and DRAINED is set once its job count is zero.

Coalescing and MSI
~~~~~~~~~~~~~~~~~~

Each queue counts the CQ entries whose B response arrived without error since its last MSI, and
records a deadline COAL.time cycles after the first of them. COAL.time is read from the context
memory with the CQ base of each entry and kept with its job until the B response, so a change of
COAL.time applies to entries addressed after the write. An MSI is requested when the count
reaches COAL.count or the deadline passes. The deadline is compared in every cycle while the count
is not zero, including a cycle in which a further entry is counted. A scan visits one group of eight
queues per cycle and offers the first requesting queue to the writer, which sends MSI_DATA to
MSI_LO/HI as a 4-byte write. The count is cleared when the MSI command is issued, with the done
pipeline taken into account, so every entry whose B response arrived before the MSI was issued is
covered by it. COAL.count of 0 disables the queue's MSIs. An MSI write error sets the global
MSI_ERROR and touches no job.

- REQ-HOST-014: an MSI is written only after at least one new CQ entry has its B response, and only
  when COAL.count entries have their B response since the last MSI or COAL.time cycles have passed
  since the first of them. Every such entry is eventually covered by an MSI, and a queue with
  COAL.count of 0 sends none. When fewer than COAL.count entries arrive and the write client is
  ready, the MSI command is issued between COAL.time and COAL.time + 40 cycles after the B response
  of the first of them, whenever the later ones arrive.
- REQ-HOST-015: an MSI write error sets STATUS.MSI_ERROR, which a write of 1 clears, and every job
  completes as without it.

Ring errors
~~~~~~~~~~~

An SQ fetch error or a CQ write error sets the queue's RING_ERROR, which stops its fetch, and marks
every job of the queue lost. Lost jobs run to their end, including ``jrel``, and the writer drops
their CQ entries in SQ order and frees their slots. A CQ entry that the writer had already presented
when the error arrived is still written. A dropped entry, the B response of an earlier entry and the
failed write of the same queue can free three slots of the queue in one cycle, and the queue's job
count takes all of them, so it reaches zero once the last job of the queue has ended. DRAINED and
IDLE then follow, and SIZE and the ring bases can be written to restart the queue. The lost index is
the failing entry's SQ index for a CQ write error, and for an SQ fetch error the SQ index of the
queue's oldest job whose entry had not reached the writer's send stage. Other queues are not
affected.

An SQ fetch error is decoded like any other beat and sets RING_ERROR four cycles after the beat is
presented on ``rd_dat``, and the commit stage refuses the queue from the second cycle after the
beat. en_host_cpl names the queue of a failed CQ write to the fetch in the cycle of its
``wr_done``, and the commit stage refuses the queue from the next cycle. RING_ERROR follows three
cycles after ``wr_done``, and the slot of the failed entry is freed in the same cycle, so the queue
never reads IDLE before its RING_ERROR is set. The read command of a commit is presented two cycles
after the commit, so in both cases the last command of the queue reaches ``rd_cmd`` before
RING_ERROR is set and none follows. What the admission queues hold plays no part in this.

Seen from ``m_axi``, a failed CQ write sets RING_ERROR exactly five cycles after its B response.
en_dma takes every B response in the cycle it is presented, registers it, looks up the client of its
ID and presents ``wr_done`` two cycles after it, with nothing that can hold it on the way.

A failed SQ read has a longer path through en_dma (the Reads section of the en_dma specification).
The R beat is taken in the cycle it is presented, registered, written into the read buffer in the
next cycle and can be read from the buffer in the cycle after. Once read, it reaches ``rd_dat`` five
cycles later, through the buffer output register and the three stages of the packer. A beat that is
read as soon as it has landed therefore reaches ``rd_dat`` eight cycles after its R beat, and
RING_ERROR is set 12 cycles after the R beat. Every cycle in which the landed beat is not read adds
one cycle, and it has one of three causes:

- Another beat is read. The buffer reads one beat per cycle, chosen round robin among its 12
  clients (ten read clients and the two list ports), so while client 0 asks, at most one beat of
  each of the other 11 clients goes ahead of it. Earlier SQ beats still in the buffer leave first.
- A landing beat of any client is written into the same one of the four buffer banks.
- Client 0 has no credit. A credit comes back seven cycles after its beat was read, so with
  CREDITS = 4 this needs four SQ beats read in the six cycles before. One entry is fetched every
  seven cycles at most, so SQ beats pile up only when the memory returns responses of ID 0 closer
  together than they were requested or earlier SQ beats were held by the other causes.

RING_ERROR of an SQ fetch error is thus set 12 cycles after the failing R beat, plus one cycle for
every beat read from the buffer ahead of it and for every cycle in which its bank is written or
client 0 has no credit. With every other client asking but no earlier SQ beat waiting and no bank
written, that is at most 23 cycles. The number of bank writes has no fixed bound, because the R
beats of every client land in the four banks, and each cycle in which a bank write keeps client 0
from asking lets the arbiter start a new round of the other clients.

- REQ-HOST-016: after a CQ write error, RING_ERROR is set, the lost index equals the SQ index of the
  failed entry, the queue fetches nothing more until RING_ERROR is cleared, every slot of the queue
  is freed and other queues complete normally.
- REQ-HOST-017: after an SQ fetch error, RING_ERROR is set, the lost index equals the number of CQ
  entries of the queue written since the ring was set up (for a ring that has not wrapped), and the
  jobs of the queue free their slots without further CQ writes. After a CQ write error or an SQ
  fetch error, whatever the timing of the B responses of the entries written before it, the job
  count of the queue returns to zero when its last job ends, and after RING_ERROR is cleared and
  SIZE is written the queue completes new entries from index 0.
- REQ-HOST-024: an SQ fetch error presented on ``rd_dat`` in cycle t sets RING_ERROR of its queue
  in cycle t + 4, whatever the ``adm`` and ``gadm`` queues hold. No fetch of the queue is committed
  from cycle t + 2, and no read command of the queue is presented from the cycle in which
  RING_ERROR is set until it is cleared.
- REQ-HOST-027: a CQ write error presented on ``wr_done`` in cycle t sets RING_ERROR of its queue in
  cycle t + 3 and frees the slot of the failed entry in that cycle. No fetch of the queue is
  committed from cycle t + 1, and no read command of the queue is presented from the cycle in which
  RING_ERROR is set until it is cleared.

Drain bound
~~~~~~~~~~~

- REQ-HOST-018: when the DMA and the units answer at once, a queue with DRAIN set or ENABLE clear
  has no job in flight 28 cycles later. This is proved by bounded model checking to a depth of 64
  cycles from reset for QUEUES = 8 and SLOTS = 2, which covers every drain that starts by cycle 36.

With a real memory the time to drain grows with the work ahead of the queue's last job. Jobs pass
en_split, en_merge and en_stripe in admission order and en_get takes its jobs in ``gadm`` order, so
every job that can delay the queue's jobs is among the J jobs in flight in the block when DRAIN is
set or ENABLE is cleared. L is the memory latency in cycles, the largest of reads and writes
including any jitter. Each of the J jobs adds a term t, which depends on its kind and on the work it
carries. G is the sglcnt of its entry, len its length in bytes, and C and N are the clen and len of
its ``gcpl``, which are those of its record (the new clen for a MIGRATE that completes OK).

======================== ===================================================================
Job                      Term t in cycles
======================== ===================================================================
PUT                      8 * L + len / 4 + G * (4 + L / 8)
GET, MIGRATE, SCRUB      16 * L + 4,096 + 2 * C + 3 * N + (C + N) * L / 256 + G * (4 + L / 8)
INVALID, fetch error     8 * L
======================== ===================================================================

A PUT that ends through ``tcpl`` keeps the term of a PUT. This is the bound of REQ-CALL-030.

- REQ-HOST-020: a queue with DRAIN set or ENABLE clear has no job in flight D cycles later, where
  D is 8,192 plus the sum of t over the J jobs, with L taken when the drain starts.

Every job is given eight latencies for its SQ fetch, free-ring refill, list fetch and first read
and the B responses of its shard, parity, record and CQ writes, taken one after another. len / 4
allows half the rate of one compressor. A list entry costs the walker one cycle (REQ-DMA-033) and
at most three read or write commands, each waiting at most L / 32 cycles for one of the 32 places
that a client keeps for its commands in flight.

The term of a read-path job adds up the work of its stages as if they ran one after another, which
bounds any overlap. It holds for the records and objects that the block writes, whose stored
length is at most N plus 8 bytes per 64 KiB block (the archive specification, "Choice of form").
The units of a shard are full except the last, so the data units of an object hold at most C + 64
bytes, and each parity unit is no longer than data unit 0 of its stripe.

=================================== ====================== ======================================
Work                                Cycles                 Reason
=================================== ====================== ======================================
record fetch, first verify, phase   8 * L                  one latency each, beyond the eight of
A and phase B beats, destination                           every job
list, last destination write, new
buffers and new record of a MIGRATE
verify pass, phase A, phase B reads 11 * (C + 64) / 64     the verify pass and phase A read every
                                                           unit at most once, so 5 * (C + 64)
                                                           bytes each with m at most 4, and phase
                                                           B reads the data units, at one 64-byte
                                                           beat per cycle
en_rs columns and rows              C + 64                 a stripe sends at most k + m columns of
                                                           data unit 0's length at one 32-byte
                                                           word per cycle, 5 * C / 32 cycles for
                                                           full stripes and 20 * (C + 64) / 32 for
                                                           the last, and at most four rows drain
                                                           at a row pair per cycle
en_hfd                              2,000 per block        the cycle bound B of en_hfd, with the
                                    + C / 4 + N / 2        source forms of the blocks adding up to
                                                           at most N
en_lzd                              N / 4                  the engine decodes at least one
                                                           sequence per cycle on the densest
                                                           blocks (REQ-LZD-019), every sequence
                                                           but a block's last gives 4 bytes or
                                                           more, and longer runs move up to 32
                                                           bytes per cycle
block parser and destination writes N / 16                 32 bytes per cycle into the parser and
                                                           one 64-byte beat per cycle of writes
en_hfc and en_stripe of a MIGRATE   N / 8 + 1.1 * (S + 64) en_hfc takes 8 source bytes per cycle,
                                                           and the new object of S bytes is
                                                           encoded and written as the old one is
                                                           read, with k + m columns per stripe
latency beyond the credits          (C + N) * L / 256      a read client of en_get keeps at least
                                                           128 beats in flight and writes move in
                                                           bursts of 64 beats, so above L = 128
                                                           a beat rate falls by at most L / 128
=================================== ====================== ======================================

The constant 4,096 takes the 2,000 cycles of one en_hfd block, the repair plan, the early pass, the
CRC compare of a SCRUB and the padding terms of 64 bytes. Together the stages need at most
1.42 * C + 0.84 * N cycles for a GET and 1.1 * C for a SCRUB. The old and new objects of a MIGRATE
hold at most N plus 8 bytes per block. A MIGRATE that completes OK reports the new clen (S = C), so
it needs at most 1.1 * C + 2.1 * N, and any other reports the old one, so it needs at most
1.42 * C + 1.8 * N. The factors 2 and 3 leave the remainder for a memory whose ready is low in up
to a quarter of the cycles. A stored object whose archive headers the block did not write can make
en_hfd emit up to 65,536 bytes for every 296 stored bytes, which the term does not cover.

``en_host_chk`` checks the bound. L comes from the plusargs ``+latency`` and ``+jitter``, and is 120
without them. The checker learns a PUT's term at its ``adm`` transfer, G of a read-path job at its
``gadm`` transfer and the job's term at its ``gcpl`` transfer. A job that leaves its slot without
either has the term of an INVALID entry. In the first cycle of every drain with jobs in flight it
takes the J jobs and the terms known so far, and adds each remaining term when it is learned. Until
then the term counts at the largest value that a record allows, with C + N at most B and G at
65,535 until the job is admitted, where B is 2^33 unless the plusarg ``+drain_bytes`` gives the
largest C + N or PUT len of a test, which the checker then requires of every job. The checker fails
when the queue still has jobs once the bound with these caps has passed, so a job that never ends
is caught at the cap. When a drain ends after the terms known so far while some are still open, the
checker waits for them and fails if the drain took D cycles or more.

Timing
------

Every path is registered at both ends and the wide selections are split across stages. The register
read path selects the queue in one stage and the register in the next. The arbiter works on
registered requests in two stages. Queue fields are selected by a registered index before any
addition. A returning beat writes SQ_HEAD with the next index that the commit computed and the order
FIFO carried, so the head needs no addition at the return. The admission outputs are selected from
the entry store by the slot number at the head of each admission FIFO. The context memory output is
registered before the 58-bit and 59-bit ring address additions, which each have a stage of their
own. The CQ room compare is split into a subtraction stage and a compare stage. MSI deadlines are
compared for equality only, against a 24-bit cycle counter. The write client's ready and the decode
of a fetch error reach only the writer's own state in the same cycle, because the per-queue
counters, the CQ tails and the job table take an issue one cycle later and the writer compares its
own queue with the failing one instead of looking up the job table. A failed write done reaches
the commit stage in its own cycle, as a compare of the failing job's queue with the granted queue
that ends in the commit stage's open flag, and starts from the done and error flops of en_dma and
the head of the write tracking FIFO.

At 64 queues, synthesis at the slow corner meets 2,083 ps with 34 ps to spare by its layout
estimate. The paths with less than 150 ps are the two ring address additions, which synthesis
builds as ripple adders because the clock leaves them the time. By the same estimate a build of
the unit for speed would have about 650 ps to spare.

Storage
-------

Only the queue context is a memory. Every other array is either read for all of its entries in
every cycle, written by several sources for different entries in one cycle or read at two ports,
and each but the entry store is below the 4,096 bits at which the wrapper places a macro.

=========================== ====== ====== =====================================================
Storage                     Bits   Kind   Reason
=========================== ====== ====== =====================================================
SQ and CQ bases, MSI        15,040 memory read for one queue at a time by the fetch commit,
address and data,                         the writer and the register path
COAL.time
SIZE, ENABLE, DRAIN,        2,944  flops  read for every queue in every cycle by the
WEIGHT, SQ_TAIL, CQ_HEAD,                 eligibility, the arbiter, the CQ room and the MSI
COAL.count                                request
fetch pointer, SQ_HEAD,     2,368  flops  compared with the tails and heads of every queue in
CQ_TAIL, phase                            every cycle, updated by the commit, the returning
                                          beats and the writer
job and in-flight counts,   3,584  flops  updated by allocation, issue, done and drop of
room, coalescing count,                   different queues in one cycle, and the deadlines
deadline                                  compared with the cycle counter in every cycle
ring error, lost index      1,088  flops  written by the error logic while the register path
                                          writes the context, lost index 768 bits wide in
                                          effect
job table                   3,632  flops  16 entries written by the decode, tcpl, scpl, gcpl,
                                          release and writer in one cycle, and the queue and
                                          dependency fields compared for every slot
entry store                 4,288  flops  read at two ports, by the heads of ``adm`` and
                                          ``gadm``
admission, order, command   756    flops  FIFOs below the wrapper's threshold
and write tracking FIFOs
=========================== ====== ====== =====================================================

Verification
------------

The testbench ``dv/unit/en_host/tb_en_host.sv`` drives the AXI4-Lite port with tasks, models host
memory, the DMA read and write clients with random ready and latency, en_tier and en_stripe with
scripted job ends, and checks every CQ entry against an expected entry built from the command. The
cases are:

=========== =====================================================================
Case        Checks
=========== =====================================================================
regs        reset values, read-back, refusals, strobes, forwarding, write and
            read together, first cycle after reset, each bit of ARC_BUSY
basic       three queues of different sizes, out-of-order ends, phase on wrap,
            tcpl and scpl ends, DMA errors, jrel
wrr         fetch order against a reference arbiter with five weights
full        CQ full back-pressure and job table full
drain       drain and disable with jobs in flight
msi         coalescing by count and by time, COAL.count 0, MSI errors
ring_error  CQ write error with jobs in flight beside a running queue, SQ fetch
            error, restart of the queue
invalid     every malformed entry, including GET, MIGRATE and SCRUB checks
read        GET, MIGRATE and SCRUB beside PUTs on two queues, ``gadm`` fields,
            ``gcpl`` ends held by ``job_busy``, CQ fields, ``jrel`` with rel
reads       200 reads back to back with random ``rready``, local and forwarded
msi_busy    an MSI on every entry of two queues while two other queues keep the
            fetch reading the context memory, so that MSI context reads wait
            behind fetch reads, with every entry covered by an MSI
streams     six GETs held on ``gadm`` while a PUT of another queue is fetched
            and admitted, and six PUTs held on ``adm`` while a GET of another
            queue is fetched and admitted
fetch_error an SQ fetch error while both admission queues hold entries, with
            RING_ERROR four cycles after the beat and no later fetch of the
            queue
sq_head     SQ_HEAD read with fetches outstanding, software refilling only the
            entries that SQ_HEAD has passed at memory latencies of 200 to 500
            cycles, and SIZE and SQ_LO refused while a fetch is in flight
cq_error    a CQ write error on 16 queues that are still being fetched, its
            ``wr_done`` placed one to eight cycles after a commit of the queue,
            with RING_ERROR three cycles after ``wr_done``, no read command of
            the queue from then on and at least one commit in the cycle of
            ``wr_done``
=========== =====================================================================

The testbench ``dv/unit/en_host/tb_en_host_cpl.sv`` drives en_host_cpl alone, as the fetch side
would, and holds back the B responses of the write client so that their timing can be swept.

============ =====================================================================
Case         Checks
============ =====================================================================
ring_error   SQ fetch and CQ write errors while earlier entries wait for their B
             response, with the responses swept across the cycles in which the
             lost entries are dropped, job counts, lost index, restart. A CQ
             write error is named with its queue in the cycle of ``wr_done``,
             and RING_ERROR and the free slot follow exactly three cycles later
msi_deadline two entries with COAL.count 8, the second one counted from three
             cycles before to three cycles after the deadline of the first, for
             COAL.time of 1, 3, 40 and 100
============ =====================================================================

The bound checkers ``en_host_chk``, ``en_host_fetch_chk``, ``en_host_cpl_chk`` and
``en_host_ctx_chk`` hold the handshake, overflow and job state assertions and the drain bound. A
``gcpl`` must name a running job, and a ``jrel`` of a read-path job needs rel. The fetch checker
requires that a commit takes a slot that is still free and reads a fetch pointer that is still
current, which fails when two grants overlap. It also requires that no commit names a queue with
RING_ERROR set, that the read command of every commit is first presented two cycles after it with
RING_ERROR of its queue still clear, that the beats of a queue return in ring order, that every beat
returns its credit in the next cycle and that no queue is reset with a fetch in flight. The
completion checker compares each queue's job count and unissued count with the slots of the job
table that belong to the queue, and requires that the writer's queue and mark are those of its job.
The context checker requires one reader a cycle, no access before the clearing sweep has ended, no
read of the word being written and a register read granted within eight cycles.

The top-level testbench follows every beat of read client 0 and every B response of ID 0. It
requires each B response at ``wr_done`` two cycles later, each R beat at ``rd_dat`` eight cycles
later plus one cycle for each cycle of a cause listed under Ring errors, a cause for every such
cycle, and RING_ERROR exactly four cycles after a failing beat at ``rd_dat`` and three after a
failed CQ write at ``wr_done``. In ``top_err_sq`` the failing beat is read from the buffer as soon
as it lands, so RING_ERROR follows its R beat by 12 cycles, and in ``top_err_cq`` RING_ERROR follows
the failing B response by five cycles. Over the SQ beats of ``top_wrr`` and ``top_random_1`` the
longest wait in the buffer was one and three cycles.

Under ``make coverage`` the unit tests take every line and every branch of ``rtl/en_host`` but one.
The queue page decode in en_host_regs checks that the queue number is below QUEUES, and with
QUEUES = 64 and a six-bit queue field that check cannot fail, so its false arm is never taken.

The proof in ``formal/en_host`` places en_host with QUEUES = 8 and SLOTS = 2 in an environment that
accepts every command at once, returns arbitrary SQ entries and errors one cycle later, completes
every admitted job in the next cycle through ``tcpl`` or ``scpl`` at random and answers forwarded
accesses at once. The AXI4-Lite inputs are free, so software may program, ring, drain, disable
and reprogram any queue. The property counts the cycles in which queue 0 has DRAIN set or ENABLE
clear with jobs in flight, and the bound is checked with the bit-level BMC engine to a depth of 64.
