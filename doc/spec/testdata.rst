Test data and PUT cases
=======================

Every byte of test data is produced by seeded generators that are defined here exactly, so the same
seed gives the same bytes on every machine and in any language. The generators are implemented in
``dv/model/enmodel/gen.py``. The PUT cases for the top-level testbench are built from them on the
reference model in ``dv/model/enmodel`` and written as text files by
``python3 dv/model/put_case.py --case NAME --out DIR``.

Random numbers
--------------

All generators draw from one 64-bit xorshift* generator. Arithmetic is modulo 2^64, and ``>>`` is a
logical shift.

======================= =====================================================================
Function                Definition
======================= =====================================================================
splitmix(v)             v = v + 0x9E3779B97F4A7C15, v = (v ^ (v >> 30)) * 0xBF58476D1CE4E5B9,
                        v = (v ^ (v >> 27)) * 0x94D049BB133111EB, result v ^ (v >> 31)
seeding                 state = splitmix(seed), or 1 when that is zero
next()                  x = state, x ^= x >> 12, x ^= x << 25, x ^= x >> 27, state = x,
                        result x * 0x2545F4914F6CDD1D
below(n)                ((next() >> 32) * n) >> 32, a value in 0 to n - 1
between(a, b)           a + below(b - a + 1)
chance(a, b)            below(b) < a
bytes(n)                ceil(n / 8) results of next(), each as 8 little-endian bytes, in
                        order, cut to n bytes
======================= =====================================================================

2:1 data
--------

The 2:1 generator builds each 64 KiB block from LZ4-like sequences of literals and copies, so its
matches never reach into an earlier block. One generator, seeded once, produces the blocks of an
object in order, and the last block is shorter when the length is not a multiple of 65536. A block
is built by repeating the steps below until it holds at least its size in bytes, and it is then cut
to its size. The draws that built the cut bytes are not returned.

1. Literal run: L = between(0, 28), then bytes(L) are appended.
2. Match length: M = between(37, 200) when chance(1, 16), otherwise M = between(4, 36).
3. When the block is still empty, bytes(1) is appended.
4. Offset: D = between(1, min(1024, n)) when chance(3, 4), otherwise D = between(1, n), where n is
   the number of bytes in the block so far.
5. M bytes are appended one at a time, each a copy of the byte D positions before it, so a copy may
   overlap itself.

Literals are uniform over all 256 byte values, so the lz4 library finds almost no matches other
than the copies. The profile gives a mean literal run of 14 bytes and a mean match of about 26
bytes. The lz4 library's default block compression (``lz4.block.compress(block,
store_size=False)``, summed over the 64 KiB blocks) reduces 1 MiB of seed 1 to a ratio of 2.01:1.
Seeds 1 to 10 give 2.00 to 2.03, and the 16 MiB of the perf case give 2.01.

Corpus
------

The corpus for the compression ratio is the concatenation of the parts below, in this order. Every
part is a whole number of 64 KiB blocks.

====== ==================================== ========= ====
Part   Content                              Bytes     Seed
====== ==================================== ========= ====
logs   text log lines                       1,048,576 11
json   JSON records, one per line           1,048,576 12
sorted sorted 64-bit keys                   524,288   13
column 32-bit values below 2^20             524,288   14
zeros  zero bytes                           262,144   15
random bytes(n)                             262,144   16
2to1   the 2:1 generator                    524,288   17
====== ==================================== ========= ====

Text parts are ASCII and are produced line by line until the part is full, then cut to its length.
Each uses the word lists below, and an index into a list is drawn with below(list length).

========== ========================================================================================
List       Entries in order
========== ========================================================================================
LEVELS     DEBUG twice, INFO twelve times, WARN, ERROR (16 entries)
COMPONENTS gateway placer scrubber indexer journal fetcher auth gc
WORDS      object stored read miss retry shard pool commit open closed latency bucket request
           done queue timeout ok compact flush segment replica lease renewed expired
DIRS       data var srv cache tmp index meta blobs
OPS        put get delete list head copy
TAGS       hot cold warm archive eu us ap ssd hdd nvme
========== ========================================================================================

A path is drawn as depth = between(2, 4), then depth entries of DIRS, then a file number
below(4096), and is written ``/d1/d2/.../fXXXX.dat`` with the file number as four lower-case hex
digits. A word group of between(a, b) words is that many WORDS entries joined by single spaces.

Log lines
~~~~~~~~~

The time stamp t starts at 1,700,000,000,000 ms. For every line t grows by between(0, 2500), and then
the fields are drawn in the order they appear::

    d{day:05} {hour:02}:{minute:02}:{second:02}.{ms:03} {LEVEL padded to 5} [{COMPONENT}] {path} {words 2 to 7} id={below(2^20)} us={below(100000)}\n

where day, hour, minute, second and ms are the fields of t in ms (day = t / 86,400,000).

JSON records
~~~~~~~~~~~~

The record number starts at below(2^24). For every record it grows by between(1, 3), then
tags = between(0, 3) TAGS entries are drawn, then the fields in the order they appear::

    {"id": ID, "user": "uNNNNN", "op": "OP", "bytes": B, "ok": true, "tags": ["t1", "t2"], "path": "PATH", "note": "WORDS"}\n

with the user number below(5000) in five digits, OP an OPS entry, B = below(2^30), ok true when
chance(15, 16) and false otherwise, the tags in quotes separated by ``", "`` (an empty list is
``[]``), and a word group of 0 to 4 words as the note. Separators are exactly as shown: a colon and
one space after each key, a comma and one space between fields.

Columns and the rest
~~~~~~~~~~~~~~~~~~~~

The sorted column starts at v = below(2^40) and writes, for every 8-byte word, v = v + below(256)
as a little-endian 64-bit value. The value column writes below(2^20) as little-endian 32-bit words.
The zeros part is all zero, and the random part is bytes(n) of its own seed.

Compression ratio
-----------------

``dv/model/ratio.py`` (``make ratio``) compresses every 64 KiB block of the corpus twice. The block's
stored size counts the 8-byte block header and the payload, which is the LZ4 block of the
compressor or, under the raw rule, the block itself. The reference size is
``len(lz4.block.compress(block, store_size=False))`` with no header and no raw rule. The script prints
both sums per part and in total, and the percentage of the stored size over the reference, and exits
with status 1 when that is above 108%. Over the 64 blocks of the corpus the stored size is 2,284,235
bytes against 2,166,489, which is 105.4%. The parts differ widely: JSON 121.1%, logs 109.2%, 2:1 data
102.5%, and the incompressible parts slightly below 100% because of the raw rule.

PUT cases
---------

A case is a complete run of the block from reset: a memory image, a register program, a list of
doorbell writes and waits, optional error ranges, and the results that the block must produce. The
reference model computes the results by executing every command to its end, one at a time, in the
order the queues are fetched.

Files
~~~~~

All numbers are hexadecimal without a prefix. Addresses are 16 digits, register addresses 4 and
register values 8.

================= =============================================================================
File              Lines
================= =============================================================================
mem.txt           ``ADDR MASK DATA``: the initial memory, one 64-byte line per row
regs.txt          ``wr REG VALUE RESP``: register writes to apply in order after reset
steps.txt         ``wr REG VALUE RESP``, ``wait REG MASK VALUE``, ``any REG MASK``,
                  ``rd REG MASK VALUE``, ``reads COUNT``, ``poke ADDR MASK DATA``,
                  ``idle CYCLES``, ``head QUEUE COUNT`` or ``ring QUEUE CYCLES``, applied in
                  order after regs.txt
errors.txt        ``err KIND LOW HIGH RESP``: error ranges of the memory,
                  ``slow LOW HIGH EXTRA``: a range whose bursts answer EXTRA cycles late, and
                  ``latency LOW HIGH SHORTEST LONGEST``: a range whose bursts answer SHORTEST
                  to LONGEST cycles after their address handshake
expect_msi.txt    ``msi QUEUE ADDR DATA COUNT TIME WRITES``: the MSI settings of a queue and
                  the number of MSI writes it must send
expect_mem.txt    ``ADDR MASK DATA``: memory contents at the end
expect_cq.txt     ``cq QUEUE SLOT ADDR MASK DATA``: every CQ entry written, in completion order
expect_regs.txt   ``rd REG MASK VALUE``: register values at the end
expect_reset.txt  ``busy QUEUE``: a queue that must have an SQ entry fetched and not yet
                  completed when a test with RESET_AFTER_CQ resets the block
expect_queues.txt ``bound QUEUE INDEX CYCLES``: the completion of SQ entry INDEX must land
                  within CYCLES of the queue's last doorbell before it, and
                  ``fetches QUEUE COUNT``: the queue's SQ entries that the memory must see read
                  in the whole run (decimal)
expect_reads.txt  ``reads QUEUE JOBS BYTES`` (decimal): the GETs of a queue that use decode
                  phase A and the bytes that phase A must read for them; written only for the
                  read-path cases whose reads can be counted (test plan, "Phase A reads")
jobs.txt          a summary of every command, its placement, shard handles and CRCs, and the
                  fetch order; for reading only
================= =============================================================================

Every file but jobs.txt ends with a line ``end N`` (N decimal), where N counts the lines above it.
The testbench stops with a fatal error on a file without that line, on a count that differs, on a
line that does not parse, and on an expect_cq.txt, expect_mem.txt or expect_regs.txt without
entries. Any other file may hold only its end line, which says that nothing is expected.

In ``ADDR MASK DATA`` rows, ADDR is 64-byte aligned, DATA is the line as a 512-bit little-endian
number (byte 0 is the last two digits) and MASK has bit i set when byte i is given. In mem.txt every
mask is all ones, and memory not listed holds zero. In expect_mem.txt only the masked bytes are
checked.

RESP is the AXI response of a register write, 0 for OKAY and 2 for SLVERR. A ``wait`` line polls the
register until its value ANDed with MASK equals VALUE, and an ``rd`` line reads it once and requires
the same. An ``any`` line reads the register back to back until a bit under MASK is set. A
``reads`` line waits until the memory holds at least COUNT read bursts in flight (decimal), and an
``idle`` line lets CYCLES clock cycles pass (decimal). A ``poke`` line writes the masked bytes of
one memory line at that point of the run, so a case can corrupt a stored shard between two
commands. A write the block must refuse because a job in flight uses the register is listed with
RESP 2 and is not applied to the model, which runs every job to its end at its doorbell. The last
line of steps.txt waits for JOBS to read 0, after which every write of the block has its response
and the end state can be checked.

The read-path cases place destination lists and destination buffers from 0x8000_0000 and the
stored objects they read from 0x2_0000_0000, away from every PUT area.

A ``slow`` line (EXTRA in decimal) delays every burst that touches a byte in LOW to HIGH - 1 by
EXTRA cycles. An ``err`` line makes every burst of KIND (``r`` for reads, ``w`` for writes) that
touches a byte in LOW to HIGH - 1 answer RESP (2 SLVERR, 3 DECERR) on every beat. LOW and HIGH are
64-byte aligned. A write burst that gets an error changes no memory, and a read burst returns zero
data. A ``latency`` line (SHORTEST and LONGEST in decimal) gives every burst that touches the range
a latency drawn from SHORTEST to LONGEST in place of the test's latency and jitter, and the first
line that a burst touches applies.

The ``head`` and ``ring`` steps and expect_queues.txt check SQ fetches at the memory port, where an
SQ entry counts as read at its AR and as answered at its R beat. Entries are numbered from the
queue's last SIZE write. A ``head`` line waits until COUNT entries of QUEUE have been read and then
reads its SQ_HEAD once. The read must end with an entry still unanswered, and SQ_HEAD must equal
some n modulo the ring size with n from the entries completed when the read starts to the entries
answered when it ends, so that it has passed no entry whose fetch has not returned. The step fails
when those bounds span the whole ring. A ``ring`` line waits for the first SQ entry of QUEUE
answered with an error and then reads the queue's STATUS back to back. RING_ERROR must read set in
a read that ends within CYCLES (decimal) of that beat. A ``bound`` line measures from the response
of the doorbell write to the cycle in which the testbench finds the CQ entry in memory.

Results
~~~~~~~

expect_mem.txt holds every shard, padding included, and every placement record, as the last write
leaves them. For a job that ends DMA_ERROR after a source read error, a list fetch error or a short
list, the record is listed with its initial contents (filled with 0xA5), because the error is known
before the record write is issued and the block must not write it. The shards of a failed job, and
its record after a shard or record write error, are not checked. The shards written before a record
write error are checked.

expect_cq.txt lists the CQ entries in the order of completion. The order between entries of one
queue is required. The order between queues is not, and a slot that a ring wrap reuses appears once
for each write. The mask has bit i set for each checked byte of the 32-byte entry. Every entry
checks cmd_id, status, phase, sq_index, queue, tier, profile, unit, pool, result and len. These
fields are zero for a command that completes INVALID or is stopped at admission (TOO_LARGE,
POOL_ERROR, NO_BUFFER). clen is checked for those and for OK entries, and not for DMA_ERROR. The
bytes 7 and 28 to 31 are not checked.

expect_regs.txt checks VERSION, JOBS and the global STATUS (MSI_ERROR clear, IDLE set). For every
queue that received commands it checks STATUS (RING_ERROR, IDLE, DRAINED, jobs in flight and the
lost index), SQ_HEAD and CQ_TAIL. DRAINED is expected set when the queue ends with ENABLE clear or
DRAIN set. An SQ fetch error advances SQ_HEAD past the failed entry, and a CQ write error advances
CQ_TAIL. For every pool that an admission chose it checks STATUS (FAILED, stored and held) and CONS,
unless a failed job returned buffers to it, in which case only FAILED and held are checked. The
store is taken to be refilled by ring reads of min(8, ring entries, entries up to the ring's end)
entries for as long as it then holds at most 64 entries.

Memory map
~~~~~~~~~~

========================= ===================================
Address                   Contents
========================= ===================================
0x0000_0000_1000_0000     SQ and CQ rings, 4 KiB aligned
0x0000_0000_2000_0000     free rings
0x0000_0000_3000_0000     source lists
0x0000_0000_4000_0000     object data
0x0000_0000_5000_0000     placement records
0x0000_0000_7000_0000     MSI addresses
0x0000_0001_0000_0000     buffers, pool f at + f * 0x1000_0000
========================= ===================================

The clock is loaded with 10^12 ns and CLK_INC with 136533. Every object's age is at least 0.1 s away
from any threshold above it, so the clock running during a simulation never moves a tier.

Catalogue
~~~~~~~~~

Unless stated, a case uses queue 0, policy 0, pool 0 with 1 MiB buffers, profile 0 with the Cauchy
coefficients c(r, j) = 1 / ((k + r) ^ j), and data from the generators above, taking the part kind in
turn from 2:1, logs, random, JSON, sorted, zeros and column by seed.

================= ==================================================================================
Case              Content
================= ==================================================================================
rs42_u4k ...      RS(4,2) and RS(8,3) at 4, 8 and 16 KiB units (six cases), objects of 1, 100,
rs83_u16k         4097, 65536, 70001 and 200000 bytes
sizes             RS(8,3) at 16 KiB, 14 objects from 1 byte to 3 MiB + 17 (generated at test time)
sgl               lists with 1-byte segments, odd addresses, segments crossing 4 KiB, and lists
                  longer than the object
wrr               queues 0 to 3 with weights 1, 2, 3 and 0, six objects each, one pool each, all
                  doorbells rung before CTRL.ENABLE
back_to_back      twelve objects behind one doorbell, RS(4,2) at 8 KiB
stripe_edges      clen exactly 2 kU, 2 kU + 1, 2 kU + 64 k + 1, 2 kU + 65, kU - 1 and 3 kU + U, for
                  RS(4,2) at 4 KiB and RS(8,3) at 16 KiB; lengths are searched with the model
replication       objects below SMALL under a k = 1 profile with m = 2 and with m = 0
too_large         each side of the buffer fit for 8, 12 and 20 KiB buffers, incompressible data at
                  the limit
no_buffer         an empty free ring, a ring one buffer short, an exact fit followed by a second
                  admission, and a disabled pool (POOL_ERROR)
one_pool          six RS(8,3) PUTs from one pool of 70 buffers, past the store depth of 64
dr2               24 single-block objects back to back, RS(8,3) at 16 KiB (generated at test time)
invalid           opcodes 0, 5 and GET, len 0 and 2^32, sglcnt 0 and 70000, an invalid policy,
                  unit code 3, an invalid profile, a small object whose REPL profile has k = 4
                  and a misaligned record, then one good PUT
ring_wrap         four-entry rings, ten commands over three laps with CQ_HEAD writes, phase flips
tiers             ages that select each of four tiers, a future ctime, profiles RS(16,4), RS(6,0)
                  and RS(3,1)
err_source_slverr SLVERR, or DECERR, on one line of a source segment, then a good PUT
err_source_decerr
err_list          SLVERR on a list line, then a good PUT
err_short         a list of 3,000 bytes for a 5,000-byte object, then a good PUT
err_shard         SLVERR on a line of data shard 1, then a good PUT
err_record        DECERR on the last line of the record, then a good PUT
err_cq            SLVERR on a CQ slot: RING_ERROR, lost index 0, the next doorbell is not fetched
err_sq            DECERR on SQ entry 1: RING_ERROR, lost index 1, no CQ entry
perf              16 objects of 1 MiB of 2:1 data, RS(8,3) at 16 KiB (generated at test time)
perf_lrc          the objects of perf under LRC(12,2,2) at 16 KiB, 256 buffers of 144 KiB
size_reset        four-entry rings, seven commands leave CQ_TAIL at 3 with phase 0, then the
                  queue is disabled, SIZE is written and two more commands run
prod_refill       a ring of 14 entries announced in three PROD writes (6, 8 and 14) while the
                  line of entries 0 to 7 answers 3,000 cycles late, then a second PUT
profile_busy      refused CFG and COEF writes to profile 0 while its PUT runs, an accepted write
                  to profile 1, the same writes accepted after the PUT, then a second PUT
msi               six PUTs on queue 0 with COAL count 3, three on queue 1 with count 8 and a
                  time of 40,000 cycles, one pool each
disable_inflight  six PUTs of 16 KiB of 2:1 data, RS(8,3) at 16 KiB; the queue is
                  disabled while three are reading
deep              three 1 MiB PUTs of 2:1 data, RS(8,3) at 16 KiB (generated at test time)
pool_return_sets  pool 8 with 192 buffers of 16 KiB in a ring of 256, sixteen PUTs of 500 to 3,000
                  bytes to it under RS(6,2) on queues 0 and 1 whose record lines answer SLVERR
                  5,880 cycles late, three PUTs of 500 bytes to pool 0 (30 buffers, RS(4,2)),
                  then 48 PUTs of one 40-byte object to pool 8 under a k = 1 profile with m = 3
cons_refill       pool 7 with a ring of 8 entries and an empty store, seven handles announced,
                  seven more written behind CONS and announced with the ring wrapped, then four
                  RS(2,1) PUTs of 100 to 8,000 bytes one after another
================= ==================================================================================

Every error case uses pool 1 for the failing job and pool 0 for the good one, so the order in which
returned buffers reach a store never changes an expected handle.

pool_return_sets is the exception. Its failing jobs are admitted from two queues, whose order is
free, and their buffers come back in an order the model does not know. The model keeps the
buffers of the failing jobs until all sixteen have completed, so that each job holds buffers of
its own, and the case leaves out the failing jobs' shards and the handles of the later records to
pool 8 from the check. Those later PUTs all store one object in identical copies, so every
buffer of the pool is still checked.


Locally repairable profiles
---------------------------

The Cauchy coefficients of the project are c(r, j) = 1 / (x_r + y_j) over GF(2^8) with the
polynomial 0x11D, with x_r = k + r and y_j = j, so c(r, j) = 1 / ((k + r) ^ j) as in the catalogue
above. The global rows of the LRC test profiles follow the same rule counted from the first global
row: global row g = r - l is row g of the Cauchy RS(k, m - l) profile, c(l + g, j) =
1 / ((k + g) ^ j). The local rows hold 1 over their group and 0 elsewhere. The model builds these
matrices with ``lrc.lrc_matrix(k, m, l)``.

LRC(12,2,2) has k = 12, m = 4, l = 2 and CFG 0x0002040C. Its global rows have the points x = 12 and
13 and y = 0 to 11. Its coefficients, in hex, are:

===== ====== ==================================== ============================
Row   Kind   c(r, 0) to c(r, 11)                  COEF words i = 0, 1, 2
===== ====== ==================================== ============================
0     local  01 01 01 01 01 01 00 00 00 00 00 00  01010101 00000101 00000000
1     local  00 00 00 00 00 00 01 01 01 01 01 01  00000000 01010000 01010101
2     global 3d aa 5d 96 ad 9d dd 98 47 a7 7a ba  965daa3d 98dd9dad ba7aa747
3     global aa 3d 96 5d 9d ad 98 dd a7 47 ba 7a  5d963daa dd98ad9d 7aba47a7
===== ====== ==================================== ============================

COEF word i of row r is at offset 0x40 + 16r + 4i, and the word for columns 12 to 15 (i = 3) is
zero. Over the 2,516 patterns of one to four erased shards of the 16, the repair plan of this
profile gives 2,251 OK (2,236 with a rebuild and 15 with only parity shards lost), 252 UNRECOVERABLE
and 13 SINGULAR (``make test-selftest``). No pattern of three or fewer erasures is singular. The
singular patterns are {0, 1, 6, 7}, {0, 1, 8, 9}, {0, 1, 10, 11}, {2, 3, 6, 7}, {2, 3, 8, 9}, {2, 3,
10, 11}, {2, 8, 11, 12}, {3, 9, 10, 12}, {4, 5, 6, 7}, {4, 5, 8, 9}, {4, 5, 10, 11}, {4, 8, 10, 12}
and {5, 9, 11, 12}. In each of them every row that holds an erased shard is chosen, so no other
choice of rows would rebuild it. The top-level SINGULAR case uses {0, 1, 6, 7}, an erase mask of
0x000C3, for a GET and for a MIGRATE.

The rewritten profile of design review LR-2 is profile 2, first loaded as RS(16,4) (CFG 0x00000410,
c(r, j) = 1 / ((16 + r) ^ j)). CFG is then written with 0x0002040C and COEF words 0 to 2 of every
row with those of LRC(12,2,2), while word 3 (columns 12 to 15) keeps its RS(16,4) values: a0 83 4b
2a in row 0, 83 a0 2a 4b in row 1, 4b 2a a0 83 in row 2 and 2a 4b 83 a0 in row 3. Masked to the
shards below k, its supports are those of LRC(12,2,2), so a GET with E = {3} is rebuilt from shards
0, 1, 2, 4, 5 and 12.

The cases of the repair plan unit are written by ``python3 dv/model/plan_case.py --out DIR`` into
``DIR/plan.txt``, one case per line with the expected result, in the format given at the top of the
script.
