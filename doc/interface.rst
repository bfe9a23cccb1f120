Enna-EC interface
=================

Enna-EC is controlled through a 32-bit AXI4-Lite subordinate port and reaches host memory through a
512-bit AXI4 manager port. Both ports run on ``clk``. Software places 64-byte commands in submission
rings (SQ) in host memory, announces them with doorbell writes, and collects 32-byte completions from
completion rings (CQ). Every byte the block reads or writes in host memory, including rings, lists,
object data, shards, records, free rings and MSI messages, passes through ``m_axi``.

This document describes release 1.2, which adds locally repairable codes to release 1.1 (the
archive format and ARC_BUSY) and release 1.0. All multi-byte fields in memory and in registers are
little-endian. Requirements are numbered ``REQ-IF-nnn``.

Ports
-----

============== ===== ====== ================================================
Port           Dir   Width  Description
============== ===== ====== ================================================
clk            in    1      block clock, 480 MHz
rst_n          in    1      asynchronous reset, active low
s_axil_awaddr  in    16     write address (byte address, bits 1:0 ignored)
s_axil_awprot  in    3      ignored
s_axil_awvalid in    1
s_axil_awready out   1
s_axil_wdata   in    32
s_axil_wstrb   in    4      must be 4'hF, else the write is refused (SLVERR)
s_axil_wvalid  in    1
s_axil_wready  out   1
s_axil_bresp   out   2      OKAY or SLVERR
s_axil_bvalid  out   1
s_axil_bready  in    1
s_axil_araddr  in    16
s_axil_arprot  in    3      ignored
s_axil_arvalid in    1
s_axil_arready out   1
s_axil_rdata   out   32
s_axil_rresp   out   2      OKAY or SLVERR
s_axil_rvalid  out   1
s_axil_rready  in    1
m_axi_awid     out   4
m_axi_awaddr   out   64
m_axi_awlen    out   8      0 to 15
m_axi_awsize   out   3      always 6 (64 bytes)
m_axi_awburst  out   2      always INCR
m_axi_awlock   out   1      always 0
m_axi_awcache  out   4      always 4'b0011
m_axi_awprot   out   3      always 3'b000
m_axi_awvalid  out   1
m_axi_awready  in    1
m_axi_wdata    out   512
m_axi_wstrb    out   64
m_axi_wlast    out   1
m_axi_wvalid   out   1
m_axi_wready   in    1
m_axi_bid      in    4
m_axi_bresp    in    2
m_axi_bvalid   in    1
m_axi_bready   out   1
m_axi_arid     out   4
m_axi_araddr   out   64
m_axi_arlen    out   8      0 to 15
m_axi_arsize   out   3      always 6
m_axi_arburst  out   2      always INCR
m_axi_arlock   out   1      always 0
m_axi_arcache  out   4      always 4'b0011
m_axi_arprot   out   3      always 3'b000
m_axi_arvalid  out   1
m_axi_arready  in    1
m_axi_rid      in    4
m_axi_rdata    in    512
m_axi_rresp    in    2
m_axi_rlast    in    1
m_axi_rvalid   in    1
m_axi_rready   out   1
============== ===== ====== ================================================

- REQ-IF-001: every AXI4 burst is INCR with at most 16 beats of 64 bytes and never crosses a 4 KiB
  address boundary.
- REQ-IF-002: ``m_axi_bready`` and ``m_axi_rready`` are high whenever the block is out of reset. A read
  burst is issued only when its destination has room for all of its beats. No idle cycle caused
  by the block falls between the W beats of one write burst, and when the W channel is free the
  first beat follows the AW handshake of its burst by at most 3 cycles.
- REQ-IF-003: responses of one AXI ID are accepted in order. Responses of different IDs may arrive
  in any order, with their beats interleaved.
- REQ-IF-004: at most 64 read bursts and 64 write bursts are outstanding.
- REQ-IF-005: the AXI4-Lite port serves one write and one read at a time. AW and W may arrive in
  either order or together. A write and a read that complete decoding in the same cycle are applied
  write first.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage synchronizer. The reset of the
memory fabric behind ``m_axi`` is asserted with it, so no response to a burst issued before the
reset arrives after it.

- REQ-IF-010: while the synchronized reset is asserted, every valid and ready output of both ports is
  low.
- REQ-IF-011: after reset every register holds its reset value from the tables below, every queue is
  disabled with all ring indices zero, the job table is empty, every pool store is empty and no pool
  is failed, every profile is invalid (k = 0), every policy is invalid, the clock and its increment
  are zero, and no interrupt is pending.
- REQ-IF-012: a register access or a doorbell in the first cycle after the synchronized reset is
  released is served normally.

Register map
------------

The 16-bit address space holds a global page, 64 queue pages, 64 policy pages, 16 pool pages and 8
coefficient profile pages. Every register is 32 bits wide. Unmapped addresses read as zero with
SLVERR, and writes to them or to read-only registers are refused with SLVERR and change nothing.

================= =================================
Range             Contents
================= =================================
0x0000 - 0x00FF   global page
0x1000 - 0x1FFF   queue q at 0x1000 + 0x40 * q
0x2000 - 0x2FFF   policy p at 0x2000 + 0x40 * p
0x3000 - 0x33FF   pool f at 0x3000 + 0x40 * f
0x4000 - 0x47FF   profile c at 0x4000 + 0x100 * c
================= =================================

Global page
~~~~~~~~~~~

====== ========= ==== ======== ==================================================================
Offset Name      Acc  Reset    Description
====== ========= ==== ======== ==================================================================
0x000  VERSION   RO   0x10002  block version: bits 31:16 major, bits 15:0 minor (release 1.2)
0x004  CTRL      RW   0        bit 0 ENABLE: queues are fetched only while set
0x008  STATUS    RW1C 0x2      bit 0 MSI_ERROR (write 1 to clear), bit 1 IDLE (read only)
0x00C  JOBS      RO   0        bits 4:0 jobs in flight
0x010  CLK_LO    RW   0        clock bits 31:0; a write stages them, a read returns the live value
                               and captures bits 63:32 for the next CLK_HI read
0x014  CLK_HI    RW   0        clock bits 63:32; a write loads both staged halves at once, a read
                               returns the value captured by the last CLK_LO read
0x018  CLK_INC   RW   0        clock increment per cycle in 2^-16 ns (16.16 fixed point)
0x01C  ARC_BUSY  RO   0        bits 6:0 activity of the archive coders (table below), other bits 0
====== ========= ==== ======== ==================================================================

The clock counts nanoseconds. It holds a 16-bit fraction below bit 0 that software cannot see and
that a clock write clears. Every cycle the 48.16 sum of the clock and CLK_INC becomes the new clock.
At 480 MHz CLK_INC is 136533.

ARC_BUSY shows what the archive encoder (en_hfc, bits 3:0) and the archive decoder (en_hfd, bits
6:4) are doing. A read returns their status three cycles before its RVALID rises. The register is
meant for monitoring, not for flow control.

=== ========== ===============================================================================
Bit Name       Set while
=== ========== ===============================================================================
0   HFC_FILL   a payload is framed into a block buffer of the encoder or its fill queue holds a
               word
1   HFC_BUILD  a filled block waits for the result of its code construction
2   HFC_ENCODE the encoder codes a block
3   HFC_DRAIN  a coded block or a passed segment is drained from the encoder
4   HFD_FILL   a block fills an input buffer of the decoder
5   HFD_DECODE the decoder decodes or rebuilds a block
6   HFD_OUTPUT the decoder holds a word for its output or outputs a block
=== ========== ===============================================================================

- REQ-IF-020: a CLK_HI write loads the staged low half and the written high half in one cycle, so an
  evaluation sees either the old or the new 64-bit value. An evaluation in the same cycle as the
  load sees the old value.
- REQ-IF-021: the clock advances by CLK_INC every cycle, with the fraction carried.
- REQ-IF-022: STATUS.IDLE is set when no job is in flight and no queue that could be fetched has
  unfetched entries (a queue stopped by RING_ERROR counts as idle).
- REQ-IF-023: ARC_BUSY reads 0 after reset and once every job has completed, and bits 31:7 always
  read 0. While a PUT to an archive tier is coded, bits 3:0 show the encoder's work, and while a GET
  decodes an archive object, bits 6:4 show the decoder's work. A write to ARC_BUSY is refused with
  SLVERR.

Queue pages
~~~~~~~~~~~

====== ========= ==== ===== ======================================================================
Offset Name      Acc  Reset Description
====== ========= ==== ===== ======================================================================
0x00   SQ_LO     RW   0     SQ base bits 31:0 (64-byte aligned, bits 5:0 ignored)
0x04   SQ_HI     RW   0     SQ base bits 63:32
0x08   CQ_LO     RW   0     CQ base bits 31:0 (32-byte aligned, bits 4:0 ignored)
0x0C   CQ_HI     RW   0     CQ base bits 63:32
0x10   SIZE      RW   0     bits 3:0 log2 of the ring size in entries (2 to 12), for SQ and CQ;
                            a write with any of bits 31:4 set is refused with SLVERR
0x14   CTRL      RW   0     bit 0 ENABLE, bit 1 DRAIN, bits 15:8 WEIGHT (0 counts as 1)
0x18   SQ_TAIL   RW   0     SQ tail doorbell (entry index)
0x1C   SQ_HEAD   RO   0     next SQ entry whose read has not returned
0x20   CQ_HEAD   RW   0     CQ head doorbell: software has consumed entries up to this index
0x24   CQ_TAIL   RO   0     next CQ entry to write
0x28   MSI_LO    RW   0     MSI address bits 31:0 (4-byte aligned)
0x2C   MSI_HI    RW   0     MSI address bits 63:32
0x30   MSI_DATA  RW   0     MSI data word
0x34   COAL      RW   0     bits 7:0 count (0 disables MSI), bits 31:8 time in cycles
0x38   STATUS    RW1C 0x6   bit 0 RING_ERROR (write 1 to clear), bit 1 IDLE, bit 2 DRAINED,
                            bits 12:8 jobs in flight, bits 31:16 SQ index of the first lost
                            completion
====== ========= ==== ===== ======================================================================

A ring of 2^SIZE entries is empty when head equals tail, and software keeps one entry free, so it
holds at most 2^SIZE - 1 commands. The block fetches SQ entries ahead of SQ_HEAD, which advances as
each fetched entry returns, so an SQ entry behind SQ_HEAD has been read and may be written again.
The block writes CQ entries with the phase bit, which starts at 1 and flips each time CQ_TAIL wraps
to 0.

- REQ-IF-030: a queue is fetched only while CTRL.ENABLE and the global ENABLE are set, DRAIN is
  clear, RING_ERROR is clear, entries before SQ_TAIL have not yet been fetched, a job slot is free,
  and its CQ has a free entry beyond the entries reserved for its jobs in flight.
- REQ-IF-031: queues with pending entries are served by weighted round robin: a queue takes up to
  WEIGHT entries in a row, then the next queue in index order with pending entries takes its turn.
  After reset the lowest pending queue takes the first turn.
- REQ-IF-032: CQ entries of one queue are written in SQ order, each only after every write of its
  job has its B response.
- REQ-IF-037: a write to SIZE sets SQ_HEAD, SQ_TAIL, CQ_HEAD and CQ_TAIL to zero and the phase
  back to 1.
- REQ-IF-033: writing SQ_LO, SQ_HI, CQ_LO, CQ_HI or SIZE while the queue is enabled or has a job or
  an SQ fetch in flight is refused with SLVERR.
- REQ-IF-034: a doorbell value that is not below 2^SIZE is refused with SLVERR.
- REQ-IF-035: with DRAIN set, or ENABLE cleared, the queue fetches no more entries, its fetched jobs
  run to their end and complete, and STATUS.DRAINED is set once none is in flight.
- REQ-IF-036: an MSI write of MSI_DATA to MSI_LO/HI is sent when COAL.count CQ entries have been
  written since the last MSI, or COAL.time cycles after the oldest of them, whichever is first, and
  only after the B response of the last CQ entry it covers.
- REQ-IF-038: RING_ERROR of a queue is set 5 cycles after the error B response of one of its CQ
  entry writes is accepted on ``m_axi``. It is set 12 cycles after the error R beat of one of its SQ
  entries is accepted, plus one cycle for each cycle in which that beat waits in the read buffer of
  the DMA engine: behind at most one beat of each of the 11 other read clients and any earlier SQ
  beats, or while a landing beat writes its buffer bank, or while the SQ client has no credit. With
  no earlier SQ beat waiting and no bank write, that is at most 23 cycles. No fetch of the queue is
  started from the cycle in which RING_ERROR is set until it is cleared, so an SQ read of the queue
  seen on ``m_axi`` after that cycle was started before it.

Policy pages
~~~~~~~~~~~~

======= ========= ==== ===== ====================================================================
Offset  Name      Acc  Reset Description
======= ========= ==== ===== ====================================================================
0x00    THR0_LO   RW   0     age threshold 0, bits 31:0 (ns)
0x04    THR0_HI   RW   0     age threshold 0, bits 63:32; thresholds 1 to 3 follow at 0x08 to 0x1C
0x20    TIER0     RW   0     bits 3:0 pool, bits 6:4 profile, bits 9:8 unit code, bit 12 FORMAT;
                             TIER1 to TIER3 follow at 0x24 to 0x2C
0x30    SMALL     RW   0     objects with len below this many bytes use the replication profile
0x34    REPL      RW   0     bits 2:0 replication profile (its k must be 1)
0x38    CTRL      RW   0     bit 0 VALID
======= ========= ==== ===== ====================================================================

Unit codes 0, 1 and 2 select stripe units of 4, 8 and 16 KiB. FORMAT selects the format in which
objects placed in the tier are stored: 0 for LZ4 blocks, 1 for the archive format (see Archive
format below). Note that the thresholds reset to
zero, so an object goes to tier 3 until software programs them. The tier of an object is the highest
i with age >= threshold i, and 0 when age is below threshold 0. Age is the clock minus ctime, and 0
when ctime is later than the clock.

- REQ-IF-040: policy fields are sampled when a PUT or MIGRATE is admitted. A later write changes only
  later admissions. A write in the same cycle as an admission is seen by later admissions only.

Pool pages
~~~~~~~~~~

====== ========= ==== ===== ======================================================================
Offset Name      Acc  Reset Description
====== ========= ==== ===== ======================================================================
0x00   RING_LO   RW   0     free-ring base bits 31:0 (64-byte aligned, bits 5:0 read back as
                            written and are not used)
0x04   RING_HI   RW   0     free-ring base bits 63:32
0x08   SIZE      RW   0     bits 4:0 log2 of the free-ring size in entries (3 to 16), bits 31:5
                            ignored
0x0C   PROD      RW   0     producer doorbell: software has placed entries up to this index
0x10   CONS      RO   0     first entry whose read has not returned
0x14   BUFSIZE   RW   0     buffer size in bytes (multiple of 4096, other values are stored and
                            used as written)
0x18   STATUS    RO   0     bit 0 FAILED, bits 14:8 buffers in the store, bits 22:16 buffers held,
                            both counts saturating at 127
0x1C   CTRL      RW   0     bit 0 ENABLE, bit 1 CLEAR (write 1 clears FAILED and empties the
                            store, reads as 0)
====== ========= ==== ===== ======================================================================

A free-ring entry is an 8-byte buffer handle: the buffer's address, 4 KiB aligned. The block reads
entries up to PROD into the pool's store and never writes the ring. CONS advances as each read
returns, so an entry behind CONS has been read and may be written again.

- REQ-IF-050: writing RING_LO, RING_HI or SIZE while the pool is enabled, or while refill reads of
  the pool are in flight, is refused with SLVERR. A SIZE write sets PROD and CONS to zero.
- REQ-IF-052: a CLEAR of a pool while an admission waits for that pool's buffers is refused with
  SLVERR and changes nothing.
- REQ-IF-051: a PROD doorbell in the same cycle as a refill read issue is seen by the next refill.

Profile pages
~~~~~~~~~~~~~

====== ========= ==== ===== =====================================================================
Offset Name      Acc  Reset Description
====== ========= ==== ===== =====================================================================
0x00   CFG       RW   0     bits 4:0 k (1 to 16), bits 10:8 m (0 to 4), bits 18:16 l (0 to m);
                            valid when all three are in range
0x40   COEF      RW   0     coefficient c(r, j) is byte j % 4 of the word at 0x40 + 16 * r + 4 *
                            (j / 4), for parity row r (0 to 3) and data shard j (0 to 15)
====== ========= ==== ===== =====================================================================

Parity shard k + r of a stripe holds, in every byte column, the sum over j of c(r, j) times data
byte j in GF(2^8) with the polynomial 0x11D. For a Reed-Solomon profile (l = 0) software loads a
Cauchy matrix, so every square submatrix of the generator is invertible.

- REQ-IF-060: a write to a profile page while any job using the profile is in flight is refused with
  SLVERR and changes nothing. For this rule a job is in flight until it has finished its memory
  accesses, which is before its CQ entry is written.

The profile of a GET, MIGRATE or SCRUB is known only once its record has been read. Until then,
from the fetch of its SQ entry on, the job counts as using every profile. The opcode itself is
known only when the entry has arrived, so every entry counts so while it is being fetched, and a
profile write can be refused then.

- REQ-IF-061: CFG holds l in bits 18:16 and reads back k, m and l as written, with its other bits
  zero. A profile is valid only when 1 <= k <= 16, m <= 4 and l <= m, so a profile with l above m
  is invalid whatever its k and m, and a PUT whose tier entry names it completes INVALID
  (REQ-IF-070).
- REQ-IF-062: a CFG or COEF write to a profile while a job using it is in flight is refused with
  SLVERR and changes nothing (REQ-IF-060), whether it changes k, m, l or a coefficient. A job
  therefore sees one k, m and l and one set of supports from its SQ fetch to its end.

Locally repairable codes
~~~~~~~~~~~~~~~~~~~~~~~~

A profile with l above 0 is a locally repairable code (LRC). Parity rows 0 to l - 1 are local and
rows l to m - 1 are global. Software loads every row through COEF as for any other profile, with
zero coefficients outside the group of a local row. A typical LRC(12,2,2) has k = 12, m = 4 and
l = 2, local row 0 over data shards 0 to 5 with coefficient 1, local row 1 over shards 6 to 11, and
two Cauchy global rows over all twelve. An LRC is a coefficient matrix with zeros, so a PUT encodes
it, a SCRUB checks it (reporting each local and global row that does not sum to zero) and the
shards are laid out exactly as for any profile.

The support of parity row r is the set of data shards j below k whose coefficient c(r, j) is not
zero. It is decoded from the coefficient registers whenever it is used. Nothing derives a group
from k and l, no coefficient is masked and no copy of a support is kept, so a rewrite of a profile,
or a reset, which clears every coefficient, leaves no stale support behind.

Once the verify pass has fixed the erasure set E, a GET or MIGRATE whose E holds a data shard
chooses the parity rows and the survivor set of its rebuild by one rule, the repair plan, for every
profile. A row is not in E when its parity shard k + r is not in E.

1. A local row not in E whose support holds exactly one erased data shard repairs that shard. When
   two such rows hold the same shard, the lower row repairs it.
2. The erased data shards that step 1 leaves are solved by rows not in E and not chosen in step 1
   whose support holds at least one of them, taken as the global rows in index order and then the
   local rows in index order, until there are as many rows as shards left. With fewer such rows the
   job completes UNRECOVERABLE.
3. The survivor set is the parity shards of the chosen rows and every data shard outside E in the
   support of a chosen row.

Every stripe of the job is rebuilt from exactly the chosen rows, one for each erased data shard,
and the rebuild reads only the units of the survivor set. A single lost data shard of an
LRC(12,2,2) stripe is therefore rebuilt by its local row from 6 units (five data units and the
local parity) instead of 12. The data units outside E are read for the output as before. More
than m erasures always leave too few rows, so they complete UNRECOVERABLE as before. When E
holds no data shard nothing is rebuilt, no row is chosen and the survivor set is empty.

The e-by-e system of the chosen rows is block triangular, because each row of step 1 covers exactly
one erased shard, so it is singular only if the rows of step 2 are. The rule makes no search: when
the chosen rows have no inverse the job completes SINGULAR. With Cauchy global rows every pattern
whose leftover shards are no more than the surviving global rows is recoverable. Whether a pattern
beyond that is singular depends on the coefficients. The test profile of the test data document
gives, over the 2,516 patterns of one to four erasures, 2,251 that complete OK (2,236 of them with
a rebuild and 15 with only parity shards lost), 252 UNRECOVERABLE and 13 SINGULAR, all of them of
four erasures such as {0, 1, 6, 7} (``make test-selftest``).

For a Cauchy profile with l = 0, every row's support holds every data shard, so step 2 takes the
lowest rows not in E and the survivor set is the k lowest-index shards outside E, as in release 1.0.
A profile with l = 0 whose rows hold zero coefficients can choose other rows than release 1.0 did,
so a pattern that completed SINGULAR there can complete OK, or UNRECOVERABLE when an erased shard
lies in no row's support.

- REQ-IF-063: the support of row r is the set of data shards below k whose coefficient in row r
  reads non-zero in the coefficient registers when the plan is made. Coefficients of shards at or
  above k and of rows at or above m have no effect on any plan. A profile rewritten with other k,
  m or l, or cleared by a reset, is planned from its registers as they now read.
- REQ-IF-064: a GET or MIGRATE whose E holds a data shard rebuilds every erased data shard from the
  parity rows that steps 1 and 2 choose, including the lower-row rule for two local rows that hold
  the same shard and the order global rows first, then local rows, each in index order, of rows
  whose support holds a shard left over. The rebuild of every stripe reads only the units of the
  survivor set of step 3, except that an early phase A started on the named shards is read again
  for the final E when the verify pass changes E.
- REQ-IF-065: when step 2 finds fewer rows than erased data shards left, a GET completes
  UNRECOVERABLE without reading its list or writing its destination, and a MIGRATE completes
  UNRECOVERABLE with nothing allocated or written.
- REQ-IF-066: when the chosen rows have no inverse for the erased data shards, a GET completes
  SINGULAR and writes nothing to the destination, and a MIGRATE completes SINGULAR, writes no
  record and returns its new buffers, whether or not another choice of rows could solve the
  pattern.
- REQ-IF-067: for a profile with l = 0 whose coefficients are a Cauchy matrix, the survivor set of
  every E that holds a data shard and no more than m shards is the k lowest-index shards outside E.

Commands
--------

SQ entry (64 bytes)
~~~~~~~~~~~~~~~~~~~

======= ====== ===========================================================================
Bytes   Field  Use
======= ====== ===========================================================================
0       opcode 1 PUT, 2 GET, 3 MIGRATE, 4 SCRUB
1       policy bits 5:0, PUT only; bits 7:6 are ignored
2-3     cmd_id returned in the CQ entry
4-7     erase  GET, MIGRATE: bits 19:0 shards to treat as lost
8-15    len    PUT: object length in bytes, 1 to 2^32 - 1
16-23   ctime  PUT: creation time in ns
24-31   sgl    PUT source or GET destination list (16-byte aligned)
32-35   sglcnt number of list entries, 1 to 65535
40-47   record PUT: where the record is written; other calls: the record to read (64-byte
               aligned)
48-55   aux    MIGRATE: where the new record is written; SCRUB: report buffer
56-59   auxlen SCRUB: report buffer capacity in entries
======= ====== ===========================================================================

Bytes 36-39 and 60-63 are reserved. The walker reads every entry of the list, so an error on an
entry beyond those that len needs still fails the job. An SGL entry is 16 bytes: address (bytes 0-7), length in bytes
(8-11, at least 1) and reserved bytes 12-15. A PUT reads exactly len bytes from the list and ignores the rest. A list that holds fewer than len
bytes completes DMA_ERROR, like a list that cannot be read.

- REQ-IF-070: an entry with an unknown opcode, len of 0 or above 2^32 - 1, sglcnt of 0, an invalid
  policy, a unit code of 3 or an invalid profile in the tier entry chosen for the object (or a
  replication profile whose k is not 1, for a small object), or a misaligned record address
  completes INVALID without a memory access beyond the SQ fetch.
- REQ-IF-071: when several admission checks fail, the status is the first of INVALID, TOO_LARGE,
  POOL_ERROR and NO_BUFFER. For INVALID and these admission failures, the CQ bytes 8 to 23 are zero.
  For DMA_ERROR, clen is not defined. After a PUT that does not complete OK, the record address
  holds no defined contents, so software must read a record only after an OK completion.
- REQ-IF-072: a GET, MIGRATE or SCRUB whose record holds a k, m or l (bytes 2, 3 and 33) other than
  the current CFG of the record's profile completes INVALID with no memory access beyond the
  record read.

CQ entry (32 bytes)
~~~~~~~~~~~~~~~~~~~

======= ======== =====================================================================
Bytes   Field    Use
======= ======== =====================================================================
0-1     cmd_id   from the SQ entry
2       status   completion status
3       phase    bit 0
4-5     sq_index SQ index of the command
6       queue    queue number
8       tier     PUT, MIGRATE: chosen tier
9       profile  PUT, MIGRATE: profile
10      unit     PUT, MIGRATE: unit code
11      pool     PUT, MIGRATE: pool
12-15   clen     stored length (headers included); MIGRATE: that of the new placement
16-23   result   PUT: k (byte 16) and m (byte 17); GET: erasures used (bits 19:0) and
                 survivor set of the repair plan (bits 51:32); SCRUB: failing stripes
                 (bits 15:0), overflow (bit 16), shards whose CRC does not match
                 (bits 51:32)
24-27   len      object length, not defined for INVALID
======= ======== =====================================================================

Completion status
~~~~~~~~~~~~~~~~~

==== ============= ==================================================================
Code Name          Meaning
==== ============= ==================================================================
0    OK            done
1    INVALID       malformed command, nothing done
2    TOO_LARGE     the worst-case stored size does not fit k buffers, nothing done
3    NO_BUFFER     store and free ring together hold fewer than k + m buffers
4    POOL_ERROR    the pool is failed or disabled
5    DMA_ERROR     a burst of the job had SLVERR or DECERR
6    UNRECOVERABLE more than m shards lost, or too few parity rows hold the lost data
                   shards, nothing written
7    DATA_CORRUPT  a block or rebuilt shard did not check
8    UNCHANGED     MIGRATE: the tier did not change, nothing moved
9    SINGULAR      the profile's coefficients cannot rebuild the lost shards, nothing written
==== ============= ==================================================================

- REQ-IF-073: the CQ entry of a GET holds E in result bits 19:0 and the survivor set of its repair
  plan in bits 51:32, with the other bits zero. The survivor set is zero when E holds no data
  shard and for INVALID and UNRECOVERABLE, it is given for OK, SINGULAR and DATA_CORRUPT, and it is
  not defined for DMA_ERROR.

Stored object
-------------

Block header (8 bytes)
~~~~~~~~~~~~~~~~~~~~~~

Each 64 KiB block of an object is stored as an 8-byte header followed by its payload. The last block
holds len modulo 65536 bytes, or 65536 when that is zero.

====== ========================================================================
Bits   Field
====== ========================================================================
16:0   stored length: payload bytes after the header
29:17  zero
30     archive: the payload is an archive block
31     raw: the payload is the block itself
63:32  CRC32C of the uncompressed block
====== ========================================================================

The payload is an LZ4 block (the LZ4 block format, no frame) unless the LZ4 block would be as long
as the block or longer, in which case the payload is the block and raw is set. In an object of an
archive tier a block can instead hold an archive block, with archive set and raw clear. A header
with both bits set is malformed. The stored object is the concatenation of headers and payloads of
all blocks in order, and its length is clen.
CRC32C is the Castagnoli CRC (polynomial 0x1EDC6F41 reflected, initial value and final XOR
0xFFFFFFFF).

Shards
~~~~~~

A policy tier entry names a profile with k data and m parity shards and a stripe unit U. The
compressed object is laid out in stripes of k * U bytes. Byte x of it belongs to stripe s = x / (kU)
and, with y = x mod kU, to data shard j = y / U at shard offset s * U + (y mod U). The unit that
holds the last byte is zero-padded to a multiple of 64 bytes. Units beyond the last byte are neither
written nor read, and count as zero in the parity. Parity shard k + r holds, for every stripe, as
many bytes as data unit 0 of that stripe.

With S = clen / (kU) full stripes and r = clen mod kU, data shard j has length
S * U + min(U, ceil64(r - jU)) where r > jU, and S * U otherwise. Parity shards have the length of
data shard 0. ceil64 rounds up to a multiple of 64.

- REQ-IF-080: every shard is written at its buffer's address, and its CRC32C covers exactly its
  length including the zero padding.
- REQ-IF-081: a PUT is TOO_LARGE when the worst-case stored size W = len + 8 * blocks exceeds
  (BUFSIZE / U) * k * U + floor64(BUFSIZE mod U), which is the largest clen whose shards fit.

Archive format
~~~~~~~~~~~~~~

The blocks of an object placed in a tier with FORMAT set are stored as archive blocks, an entropy
coded form of the LZ4 or raw block defined in the archive format document. A block is coded only
when that makes it at least 512 bytes shorter, so an archive object can hold blocks of all three
kinds, and the admission bound W holds for both formats. Reads give back the uncompressed data
whatever the format. A MIGRATE between tiers of different formats recodes the object, and its
completion reports the new clen. A MIGRATE of an object whose record holds the archive format is
admitted with the worst-case size W of a PUT in place of its clen, because decoding can lengthen
the object up to W.

================================= ========================== ==================================
Call                              Blocks written             Record byte 32
================================= ========================== ==================================
PUT to an LZ4 tier                LZ4 or raw                 0
PUT to an archive tier            archive, LZ4 or raw        1
MIGRATE to an LZ4 tier            LZ4 or raw                 0
MIGRATE to an archive tier        archive, LZ4 or raw        1
GET, SCRUB                        none                       read, not checked
================================= ========================== ==================================

An archive block that fails a check of the archive format document completes a GET or MIGRATE
DATA_CORRUPT, and a MIGRATE then leaves its old placement as it was.

Placement record (320 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======== ========== =================================================================
Bytes    Field      Use
======== ========== =================================================================
0        version    1
1        profile
2        k
3        m
4        tier
5        pool
6        unit       unit code
7        policy
8-15     len        object length
16-23    clen       compressed length
24-31    ctime
32       format     0 LZ4, 1 archive: the FORMAT bit of the tier the record was written for
33       l          local parity rows of the profile, 0 for a Reed-Solomon profile
34-63    reserved   zero
64-223   handle[20] buffer handle of shard i at 64 + 8 * i, data shards first; unused zero
224-303  crc[20]    CRC32C of shard i at 224 + 4 * i; unused zero
304-319  reserved   zero
======== ========== =================================================================

- REQ-IF-082: a PUT and an OK MIGRATE write the l of the profile they stored the object with into
  record byte 33, with bits 7:3 zero. A record written before l existed holds zero there and reads
  back under its Reed-Solomon profile as before.

Scrub report entry (16 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ====================================================
Bytes  Field
====== ====================================================
0-3    stripe index
4-7    bits 3:0 parity rows that do not match
8-15   reserved, zero
====== ====================================================

Where requests meet
-------------------

============================================ ====================================================
Case                                         Outcome
============================================ ====================================================
SQ doorbell while the queue is being fetched the fetch in progress reads up to the tail it
                                             sampled; the new entries follow in order
CQ doorbell in the cycle a CQ entry is       both take effect; the freed entries count from the
written                                      next cycle
register write to a policy during an         the admission sees the old value (REQ-IF-040)
admission
queue base or size write while in use        SLVERR (REQ-IF-033)
two queues admitting to one pool             admissions are served one at a time in job order;
                                             the order between queues is free
coefficient write to a profile in use        SLVERR, nothing changes (REQ-IF-060)
CFG write to a profile in use, of k, m or l  SLVERR, nothing changes, and the job keeps the k, m,
                                             l and supports its record was checked against
                                             (REQ-IF-062)
a GET, MIGRATE or SCRUB of a record whose l  INVALID with no memory access beyond the record
no longer matches its profile (the profile   read (REQ-IF-072)
rewritten after the record was written)
clock write during an evaluation             the evaluation sees the old or new value, never a
                                             mix (REQ-IF-020)
CQ full                                      the queue is not fetched; a completion never waits
                                             for CQ space (REQ-IF-030)
job table full                               no queue is fetched until a job ends
abort return and allocation on one pool in   both take effect; the order is free
one cycle
PROD doorbell during a refill read           the next refill sees it (REQ-IF-051)
pool CLEAR while an admission waits for it   SLVERR, nothing changes (REQ-IF-052)
pool CTRL write while an admission waits     taken at once, and an admission whose pool it
for that pool's buffers                      disables completes POOL_ERROR
queue disabled with its jobs' bursts in      fetching stops; the jobs run to their end
flight                                       (REQ-IF-035)
a MIGRATE and PUTs waiting to be stored      stored one object at a time in admission order,
                                             each from its own source; a PUT admitted after the
                                             MIGRATE waits for the MIGRATE's object
a GET, MIGRATE or SCRUB rung while the       its record may be read before it is written, so it
command that writes its record (a PUT, or a  completes INVALID or sees the old record. Software
MIGRATE with that aux) is in flight          rings it once that command's CQ entry has arrived
a block passed behind a block being coded    it waits, so every object keeps its block order
a job aborted in the middle of a block       the partial block is passed unchanged, the object
                                             ends there, and the job completes DMA_ERROR with
                                             its new buffers returned and no record written
reset in the middle of a block being coded   the block and every job in flight are dropped
or decoded                                   as for any reset (REQ-IF-011)
============================================ ====================================================
