en_tier
=======

en_tier keeps the block's nanosecond clock, the 64 placement policies and the 16 buffer pools. It
admits every PUT that en_host passes on: it picks the tier from the object's age, checks that the
object fits, takes k + m buffers from the chosen pool and sends the plans to en_split and
en_stripe. A job that cannot be placed is completed at once on ``tcpl`` and takes nothing. It
also admits the MIGRATE requests of en_get, which re-place an object that is already stored. The
pools' free rings are read ahead through DMA read client 1 into an on-chip store, so that an
admission finds its buffers on chip.

The unit is built from five modules:

================= ==================================================================
Module            Contents
================= ==================================================================
en_tier           register decode for ``treg``, the clock, response merge
en_tier_adm       policy table, admission sequence, plans, ``tcpl`` and ``mres``
en_tier_pool      admission view, pool store, return store, job and set tables, mover
en_tier_pool_regs pool page registers, window pointers, fill, return and held counts
en_tier_refill    refill scan, read commands, beat buffer and the writes of ring entries
================= ==================================================================

en_tier_pool_regs holds the state of every pool. en_tier_pool passes it each event that moves a
count (reservation, beat arrival, store write and read, direct take, move, drop, allocation start
and release)
with its pool, and reads the pool state back as vectors with pool 0 in the low bits.

Register and memory layouts, status codes and the REQ-IF requirements are in the interface
document. This manual adds what is particular to en_tier. Requirements are numbered
``REQ-TIER-nnn``.

Ports
-----

All streams follow the handshake rules of the architecture document. ``treg``, ``jrel``,
``rd_dat`` and ``rd_credit`` are pulses.

=============== ===== ========================================================================
Port            Dir   Fields
=============== ===== ========================================================================
treg            in    valid, write, addr[15:0], wdata[31:0], and the response done, rdata[31:0], err
adm             in    valid/ready, job[3:0], queue[5:0], len[31:0], ctime[63:0], policy[5:0],
                      sgl[63:0], sglcnt[15:0], rec[63:0]
madm            in    valid/ready, job[3:0], policy[5:0], len[31:0], ctime[63:0], clen[31:0],
                      tier[1:0] (the record's tier), rec[63:0] (where the new record goes), fmt
                      (the record's format)
tcpl            out   valid/ready, job[3:0], status[7:0]
mres            out   valid/ready, job[3:0], status[7:0], tier[1:0], profile[2:0], unit[1:0],
                      pool[3:0], k[4:0], m[2:0], fmt
splan           out   valid/ready, job, len, sgl, sglcnt
wplan           out   valid/ready, job, k[4:0], m[2:0], l[2:0], profile[2:0], unit[1:0],
                      pool[3:0], tier[1:0], policy[5:0], len, ctime, rec, mig, fmt
whdl            out   valid/ready, handle[63:0], last
jrel            in    valid, job[3:0], abort
prof_busy       out   [7:0], one bit per coefficient profile
prof_cfg        in    k[39:0], m[23:0], l[23:0], valid[7:0], five bits per profile for k and
                      three for m and l
rd_cmd          out   valid/ready, addr[63:0], len[23:0], job (0), tagged (0), eop (1)
rd_dat          in    valid, data[511:0], bytes[6:0], eop, err
rd_credit       out   one pulse per beat freed
=============== ===== ========================================================================

The module parameters are POOLS (16), STORE_DEPTH (384), PREFETCH (64), SETS (16), SLOTS (20) and
BEATS (4). STORE_DEPTH must be at least PREFETCH + SETS * SLOTS (see Pools). Only the formal proof
uses other values. en_dma must start read client 1 with at most BEATS credits,
because refill beats are buffered without back-pressure.

Clock
-----

The clock is a 64-bit nanosecond count with a 16-bit fraction below it. Every cycle the 48.16 sum
of the clock and CLK_INC becomes the new value. The low 32 bits of the sum are added in one step
and the carry selects between the upper 48 bits and their increment, which is formed in parallel.

A CLK_LO write is held in a staging register and does not change the clock. A CLK_HI write loads
the staging register, the written high half and a zero fraction in one cycle, and the clock does
not advance in that cycle. An admission samples the clock in the cycle its ``adm`` transfer
happens, so an admission in the cycle of a load sees the old value.

- REQ-TIER-001: a CLK_LO write changes no value that a register read or an admission can observe
  until the next CLK_HI write.
- REQ-TIER-002: a CLK_HI write sets the clock to the written high half and the staged low half
  with a zero fraction in one cycle. An admission accepted in the cycle the write takes effect
  uses the value before the write.
- REQ-TIER-003: n cycles after a load of V, with CLK_INC constant at I, the clock is
  V + floor(n * I / 65536), including carries into bits 63:32.
- REQ-TIER-004: a CLK_LO read returns bits 31:0 of the clock and captures bits 63:32. A CLK_HI read
  returns the half captured by the last CLK_LO read.

Admission
---------

Admissions are served one at a time in arrival order. ``adm_ready`` and ``madm_ready`` are high
only while no admission is in progress, and the two kinds share one admission sequence. When a
PUT and a MIGRATE wait together, the kind that was not served last is taken, so neither can hold
the other off for more than one admission. An accepted admission runs a fixed sequence of 20
cycles:

======= ==================================================================================
Cycles  Step
======= ==================================================================================
0 - 8   read the eight policy rows, form age = now - ctime in four 16-bit parts
9 - 10  compare the age with the four thresholds in 32-bit halves, choose the tier
11      select the tier entry, and the profile REPL instead for a small object
12 - 14 count the blocks, form the worst-case size, sample k, m, l and the pool state
15 - 18 form the largest clen that fits, compare
19      decide: complete on ``tcpl``, take buffers, or wait for the store
======= ==================================================================================

The policy table holds eight rows of two 32-bit words per policy in two en_ram_1r1w instances of
512 x 32 bits, even words in one and odd words in the other. A register write goes straight to
its word, so no read-modify-write is needed. The table's read port serves the admission first,
and a register read waits for a free cycle. A policy register write waits while an admission is
being accepted or reads its rows, so the admission sees the fields as they were when it was
accepted. Unused field bits are not stored and read as zero. The macros are not cleared at
reset, so a bit per word in flops records whether the word has been written since reset, and an
unwritten word reads as zero both for the admission and on ``treg``.

The profile of a small object is chosen from REPL, while its pool, unit and format still come
from the tier entry. ``prof_busy`` is set for the chosen profile from the cycle after the choice, and k,
m, l and valid are sampled from ``prof_cfg`` two cycles later, so a profile write accepted by en_rs
after ``prof_busy`` rose cannot change them under the admission.

The checks, in order of priority:

============ ===============================================================================
Status       Condition
============ ===============================================================================
INVALID      VALID clear, unit code 3, the profile's k, m or l out of range (``prof_cfg`` valid
             clear), or a small object whose profile has k other than 1
TOO_LARGE    W > L, where W = len + 8 * ceil(len / 65536), U = 4096 << unit and
             L = (BUFSIZE / U) * k * U + floor64(BUFSIZE mod U)
POOL_ERROR   the pool is FAILED or its ENABLE is clear
NO_BUFFER    fewer than k + m buffers in the pool's store, its refill reads in flight, its
             waiting returns and its ring (PROD minus the read pointer, modulo the ring size)
             together
============ ===============================================================================

U is a power of two, so the quotient and remainder are bit fields, and k is at most 16, so the
product is a 32 x 5 multiply in its own cycle. With no failure, the admission takes k + m buffers
when it has a return set and the buffers are on chip: a free set and k + m handles in the store,
or, with no set free, a waiting set of the same pool whose handles and the store together hold
k + m (see Return sets). Otherwise it waits and repeats the POOL_ERROR check every cycle against
the pool state of that cycle, so a pool that fails while the buffers arrive is not used. The
count behind the NO_BUFFER check cannot fall while the pool stays enabled and not failed,
because a CLEAR of the pool is refused during the wait, so it is not repeated. The wait ends
when a refill read or a move from the return store has brought the buffers, which is bounded by
the read latency, and, when no set is free, when the mover has emptied one, which takes at most
360 cycles (see Return sets). No admission completes NO_BUFFER for want of a set.

``splan`` and ``wplan`` are offered together, and the handles follow on ``whdl``, first those
taken from a waiting set and then those read from the store, data shards first and ``last`` on
the final one. The next admission is accepted once both plans are taken and every handle is
queued for ``whdl``.

- REQ-TIER-010: age is now - ctime when ctime is not later than now and 0 otherwise, where now is
  the clock in the cycle the admission is accepted.
- REQ-TIER-011: the tier is the highest i with age >= THRi, in 64-bit unsigned comparison,
  whatever the order of the thresholds, and 0 when no threshold is reached.
- REQ-TIER-012: pool and unit come from TIERi of the chosen tier, and the profile too unless len
  is below SMALL, in which case the profile is REPL.
- REQ-TIER-013: an admission completes INVALID, TOO_LARGE, POOL_ERROR or NO_BUFFER under the
  conditions of the table above, checked in that order, and then sends no plan and takes no
  buffer.
- REQ-TIER-014: TOO_LARGE holds exactly when W > L for every unit code 0 to 2 and every k from 1
  to 16, so len at the limit is admitted and one byte more is not.
- REQ-TIER-015: a NO_BUFFER admission changes no pool count, no CONS and issues no read.
- REQ-TIER-016: an admitted job gets one ``splan``, one ``wplan`` with the tier, profile, unit,
  pool, k and m of REQ-TIER-010 to 012 and the fields of its ``adm`` request, and exactly k + m
  distinct handles of the chosen pool on ``whdl``, the last with ``last`` set.
- REQ-TIER-017: a policy write issued during an admission is seen by later admissions only.
- REQ-TIER-018: ``prof_busy`` has the bit of a job's profile set from before k and m are sampled
  until the job's ``jrel``, and of a failed admission until its ``tcpl`` is taken.

The plan also carries l, the number of local parity rows of the profile, which en_stripe writes
into record byte 33. en_tier makes no other use of it. A profile whose l is above m has its valid
bit cleared by en_rs and completes INVALID through the check above.

- REQ-TIER-060: the ``wplan`` of an admitted PUT or MIGRATE carries as l the l of its profile,
  sampled together with k and m.

MIGRATE
~~~~~~~

A MIGRATE admission (``madm``) runs the same sequence as a PUT, with the clock sampled in the
cycle of its transfer, and chooses tier, profile, unit and pool by the same rules from its
policy, len and ctime. It then differs in these points:

- When the chosen tier equals ``madm_tier``, the answer is UNCHANGED, and no other check is
  made.
- Otherwise the checks of the table above follow in the same order, except that TOO_LARGE
  compares clen itself with L, because the stored size of the object is known. This is exactly
  the largest clen whose shards, with the padding of the last stripe, fit k buffers of the new
  pool. A record of the archive format (``madm_fmt`` = 1) is the exception, and is compared
  as a PUT with W, because decoding can lengthen the object up to W.
- Every answer goes to en_get on ``mres`` and none on ``tcpl``. With OK, the buffers are taken
  as for a PUT and ``mres`` is offered together with ``wplan``. The plan carries mig = 1 and
  rec = ``madm_rec``, and no ``splan`` is sent, because en_get supplies the object.

The fields of ``mres`` other than job and status are defined only for OK. The buffers of a
MIGRATE are held until its ``jrel`` and are then released or returned as for a PUT, and
``prof_busy`` covers its new profile in the same way.

- REQ-TIER-050: PUT and MIGRATE admissions are taken one at a time, never both in one cycle,
  and when both wait the kind not taken last goes first.
- REQ-TIER-051: a MIGRATE whose chosen tier equals its record's tier is answered UNCHANGED and
  takes no buffer, changes no pool count and sends no plan.
- REQ-TIER-052: a MIGRATE is TOO_LARGE exactly when clen > L, for every unit code 0 to 2 and
  every k, so clen at L is admitted and L + 1 and L + 64 are not, whatever the worst-case size
  of len.
- REQ-TIER-053: a MIGRATE that fails INVALID, TOO_LARGE, POOL_ERROR or NO_BUFFER, checked in
  that order, is answered on ``mres`` with that status, takes no buffer, changes no pool count or
  CONS, and issues no read.
- REQ-TIER-054: an admitted MIGRATE gets ``mres`` OK with the tier, profile, unit, pool, k and
  m of REQ-TIER-010 to 012, one ``wplan`` with mig = 1, rec = ``madm_rec`` and those fields, and
  exactly k + m distinct handles on ``whdl``. It gets no ``splan`` and no ``tcpl``.
- REQ-TIER-055: the buffers of an admitted MIGRATE are held until its ``jrel``, which releases
  them to software or returns them to the store as for a PUT, and ``prof_busy`` holds its profile
  until then.

Format
~~~~~~

Bit 12 (FORMAT) of each tier entry TIER0 to TIER3 is stored with the entry's other fields and
selects the archive format for objects placed in that tier. It resets to 0, the LZ4 format, and
reads back as written. The admission takes it from the chosen tier entry together with pool and
unit, also when a small object takes its profile from REPL. The plan carries it as ``fmt``, and
en_hfc codes the object's blocks when it is set. The ``mres`` of a MIGRATE carries the same bit,
which tells en_get whether the new tier keeps archive blocks.

- REQ-TIER-056: bit 12 of TIER0 to TIER3 reads back as written and reads 0 after reset and in a
  policy page that has not been written. Bits 31:13, 11:10 and 7 of a tier entry read as 0.
- REQ-TIER-057: the ``wplan`` of an admitted PUT or MIGRATE carries as ``fmt`` bit 12 of the
  chosen tier entry, whether the profile comes from the entry or from REPL.
- REQ-TIER-058: the ``mres`` of an admitted MIGRATE carries as ``fmt`` the same bit as its
  ``wplan``.
- REQ-TIER-059: a MIGRATE with ``madm_fmt`` = 1 is TOO_LARGE exactly when W > L, whatever its
  clen, and one with ``madm_fmt`` = 0 exactly when clen > L.

Pools
-----

Every pool has its registers in flops and a window of the pool store, which keeps up to
STORE_DEPTH = 384 handles as a ring with head, tail and stored count. The pool store is one
en_ram_1r1w of 6,144 x 64 bits that holds the sixteen windows side by side, pool p at addresses
384p to 384p + 383. Head and tail are held as store addresses and wrap from the last address of
the window to its first, so no arithmetic lies between them and the memory. The write port takes
refill entries and moves from the return store, moves first, and the read port serves allocation
alone.

Each pool keeps these counts:

======== ===============================================================================
Count    Meaning
======== ===============================================================================
stored   handles in the store window
fill     stored plus refill entries requested and not yet written, plus moves under way
ret      handles of aborted jobs waiting in the return store
held     handles allocated and not yet released or returned
======== ===============================================================================

The window is sized so that fill + ret + held never exceeds 384. Refill adds entries only while
fill + ret stays within PREFETCH = 64, held and ret together never exceed the 320 slots of the
return sets, and every other event moves a handle from one count to another or out of the block.
A waiting handle therefore always has room in its window.

The count behind NO_BUFFER is fill + ret + ring, so it covers the store, refill reads in flight,
waiting returns and the entries from the read pointer up to PROD. Held buffers are not counted.

Refill
~~~~~~

A scan visits one pool every three cycles and stays on a pool while it keeps issuing. It issues a
read of e = min(8, ring entries, entries up to the ring's end) entries when the pool is enabled
and not failed and fill + ret + e <= 64. Ring entries are counted from a read pointer inside the
block. The read covers e * 8 bytes at RING + 8 * read pointer with eop set, so it arrives as one
beat, and the read pointer advances by e when the read is issued. The entries count in fill from
then on. At most eight reads are outstanding, counting those whose beats wait in the buffer.

Each read's pool and entry count enter two FIFOs when it is issued. Read client 1 returns beats
in command order, so the first FIFO names each beat as it arrives, and CONS advances by the
beat's entry count then, with ``err`` set or not. An entry behind CONS has therefore been read
and may be written again. Beats enter a four-beat buffer and are written to the store one entry
per cycle, and the second FIFO names each beat until it leaves the buffer, when a credit is
returned. Held buffers do not limit refill, and waiting returns count against PREFETCH like
stored handles.

A beat with ``err`` set marks the pool FAILED, and its entries are dropped and leave fill. A
failed pool issues no reads until software writes CLEAR. Beats already requested still land.

Allocation, release and return
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An allocation reads k + m handles from the head of the pool's window, one per cycle, and each
handle leaves stored and fill as it is read. The read data passes the row select of the store's 48
macros into a register, and in the next cycle the handle goes to ``whdl`` and to the job's set in
the return store. A handle is therefore in exactly one place: the store window, a job's set, or
software. An allocation that takes over a waiting set first reads handles from that set, and each
of them leaves ret as it is read and stays in its slot as the job's own.

``jrel`` with abort = 0 releases the job: held drops by k + m and the handles belong to software.
With abort = 1 the job's handles become waiting handles of its set, held drops and ret grows by
k + m, all in the cycle of the pulse. A mover takes sets with waiting handles one at a time,
lowest set first, and copies one handle per cycle back to the store of its pool while fill is
below 384, and each copy moves one buffer from ret to fill. The mover pauses while an allocation
runs, because both use the read port of the return store. A ``jrel`` for the job whose handles
are still being read is held until the last one has been written, so a set never returns slots
that were not yet written.

Return sets
~~~~~~~~~~~

The return store is one en_ram_1r1w of 320 x 64 bits, made of 16 sets of 20 handles. The slots
of a set are used as a ring. Each set keeps its pool, the slot of its first waiting handle (lo),
the number of waiting handles (wait) and the size of its live job (live, zero when it has none).
The waiting handles lie in the wait slots from lo, and the live job's handles in the live slots
that follow them, so wait + live never exceeds 20. The mover takes waiting handles from lo
upward. An abort adds the live slots to the waiting ones, which are contiguous with them, and a
release drops them. A set is free when wait and live are both zero.

An allocation takes a free set when there is one. Because an abort turns the job's own slots
into waiting handles, a return never needs room and never waits, and the job number can be used
again at once. An admission that finds no free set waits until the mover has emptied one, or
takes over a waiting set of its own pool with no live job. With w waiting handles and a need of
n, it takes the top d = min(w, n) waiting handles directly, then reads n - d handles from the
store into the slots that follow. The set keeps w - d waiting handles below the new job, and d
handles leave ret.

The wait for a set is bounded. At most 15 other jobs are live while an admission runs, because
its own job number is free, so at least one set has no live job. No allocation runs during the
wait, so the mover does not pause, and no handle enters a set. The mover therefore copies at
most 320 handles and starts at most 31 times (once per set, and once more per abort that adds
handles to the set it is draining) before that set is empty. With the three cycles in which the
admission sees the free set and starts, an admission that finds no free set has one within 360
cycles, and starts then if its buffers are on chip.

Pool registers
~~~~~~~~~~~~~~

The rules of the interface document apply, with these additions.

- A SIZE write refuses values outside 3 to 16, and sets PROD, CONS and the read pointer to zero.
- A SIZE, RING_LO or RING_HI write is refused while refill reads of the pool are in flight, from
  their issue until their beats arrive, so that no beat of the old ring can move the CONS of the
  new one. Software disables the pool and writes again once the reads have returned, which takes
  one read latency.
- A PROD write refuses values not below 2^SIZE.
- STATUS bits 14:8 are stored and bits 22:16 are held, both saturating at 127.
- CLEAR empties the window (head to tail, stored out of fill) and clears FAILED. Refill reads
  in flight and waiting returns still arrive.
- A CTRL write to the pool of an admission in progress waits until the admission ends, which
  takes a bounded number of cycles once it has its buffers. While the admission waits for
  buffers, a CTRL write without CLEAR is taken at once, and a cleared ENABLE completes the
  admission POOL_ERROR. A CTRL write with CLEAR during that wait is refused with SLVERR and
  changes nothing, because the wait relies on the count that the CLEAR would lower.
- A pool register write waits while the refill scan is between its check and its reservation,
  which is at most two cycles.

- REQ-TIER-030: refill reads of a pool are issued only while it is enabled and not failed, each
  for 1 to 8 entries inside the ring, and never bring fill + ret above PREFETCH (64).
- REQ-TIER-031: held buffers do not limit refill. Six RS(8,3) PUTs to one pool admitted while
  the earlier ones hold their buffers all succeed when store and ring hold 66 or more, and
  back-to-back RS(16,4) PUTs to one pool with entries in its ring never wait for buffers with a
  read latency of 24 cycles.
- REQ-TIER-032: a free-ring read error sets FAILED, and later admissions to the pool complete
  POOL_ERROR until CLEAR, as does an admission that is waiting for the failing read.
- REQ-TIER-033: a handle leaves a store only into one job, and is never given to a job while
  another job or software owns it.
- REQ-TIER-034: after ``jrel`` with abort = 1 every handle of the job is in its pool's waiting
  returns and later back in its store, and none is lost. After abort = 0 none of them is anywhere
  in the block.
- REQ-TIER-035: STATUS reports FAILED, stored and held as listed above.
- REQ-TIER-036: pool register writes that break the rules above are refused with SLVERR and change
  nothing.
- REQ-TIER-037: an admission that finds no free set while a set of its own pool holds only
  waiting handles is admitted from that set and the store when they hold k + m together, whether
  the set holds fewer, as many or more handles than it needs, and every handle stays owned once.
- REQ-TIER-038: fill + ret + held of a pool never exceeds 384, and a pool with waiting returns
  always has room in its window. While an admission waits, no more than 360 cycles pass in a row
  without a free set before it starts, and no admission completes NO_BUFFER for want of a set.
- REQ-TIER-039: an admission waiting for buffers completes POOL_ERROR when a refill read error
  fails its pool in the cycles in which its last buffers arrive. A CLEAR of its pool during the
  wait is answered with SLVERR, and a register access is never held while an admission waits.
- REQ-TIER-061: CONS advances by a read's entry count only when the read's beat arrives, with or
  without ``err``, so it never passes an entry whose read has not returned. A CONS read while a
  read is in flight returns the value before that read.
- REQ-TIER-062: a SIZE, RING_LO or RING_HI write while refill reads of the pool are in flight is
  refused with SLVERR and changes nothing.

Registers and reset
-------------------

``treg`` requests are decoded in the cycle after the pulse. Clock registers answer three cycles
after it, policy and pool registers four or more, later when their table is busy. Unmapped
offsets, including policy word 0x3C and pool offsets 0x20 to 0x3C, answer SLVERR with zero data.

- REQ-TIER-040: a register access in the first cycle after reset is served.
- REQ-TIER-041: after reset the clock, CLK_INC, every policy register read back through
  ``treg`` after being written, every pool register, CONS and STATUS are as the interface
  document gives.

Memories
--------

=========== ===================== ===================================== ======
Memory      Organisation          Wrapper                               Macros
=========== ===================== ===================================== ======
policies    2 x 512 x 32 bits     en_ram_1r1w (fakeregfile_128x64)      8
pool store  6,144 x 64 bits       en_ram_1r1w (fakeregfile_128x64)      48
return sets 320 x 64 bits         en_ram_1r1w (fakeregfile_128x64)      3
=========== ===================== ===================================== ======

Pool registers and counts, the window pointers, the job and set tables and the 1,024 written bits
of the policy table are flops.

The pool store's address and enables come from flops through the pool select of the window
pointers and the row decode, with no adder. Its read data leaves the macros 218 ps after the
clock and passes the 48-to-1 row select, driven by the registered row of the read, into a
register, so the path ends there and has more than 1.7 ns for that select at 2,083 ps.

Verification
------------

The unit testbench drives ``treg`` with register tasks, serves refill reads from a memory model
with a set latency and an error address range, and compares every admission with a reference
model of the tier rule and the checks written from this manual. It tracks the owner of every
handle. The bound checkers en_tier_chk, en_tier_refill_chk and en_tier_pool_chk hold the
handshake rules, the FIFO levels, the pool counts and the ownership of every handle as concurrent
assertions.

================= =========================================================================
Test              Case
================= =========================================================================
tier_rule         ctime later than now, age at and one below each threshold, thresholds out
                  of order, invalid policy, unit code 3, invalid profile, read back, an
                  LRC(12,2,2) profile, l equal to m and l above m
small             replication profile below SMALL, at SMALL, REPL with k other than 1
too_large         limit, limit + 1 and limit - 1 for unit codes 0 to 2, k of 1, 3, 8 and 16,
                  three buffer sizes
no_buffer         empty ring, one buffer short, exactly enough, no side effect
pool_error        ring read error, disabled pool, CLEAR, refused pool writes, read error
                  during a wait
six_puts          six RS(8,3) PUTs to one pool while the earlier ones hold buffers
rs16              40 back-to-back RS(16,4) PUTs to one pool, no wait for buffers
abort             aborts with the store at its prefetch depth, all 40 and then 100 returns back
                  in the store at once, job numbers reused on another pool, an abort held while
                  the job's handles are read, every handle back
setstall          16 aborts leave every set with returns, which all reach the store (STATUS
                  saturates at 127), an admission to another pool, 53 admissions to the pool
                  while aborts come and go, 30 admissions that find no free set and take over
                  the set their job has just left, with fewer, as many and more waiting handles
                  than they need, every handle back
abort_flood       16 aborted jobs of RS(6,2) hold 128 buffers of a pool whose store has refilled
                  to 64, then three PUTs to another pool complete OK, and all 192 buffers end in
                  the store
cons_late         a ring of 8 with PROD = 7 and reads answered 200 to 600 cycles late: CONS reads
                  0 while the read is in flight, SIZE and RING writes are refused until it
                  returns, software refills only the entries behind CONS, and four RS(2,1) PUTs
                  get twelve distinct handles
late_fail         refill read error right behind the buffers a waiting admission needs, CLEAR
                  during the wait
migrate           UNCHANGED without side effects, a change from every other tier released by
                  ``jrel``, a change returned by an abort, NO_BUFFER and POOL_ERROR without side
                  effects, invalid profile and policy, a small object, a PUT beside them
mig_too_large     clen at L, L + 1, L + 64 and L - 64 for unit codes 0 to 2, k of 1, 3, 8 and
                  16, three buffer sizes, with len equal to clen
mig_arb           six PUTs and six MIGRATEs offered together: alternate service, plans in the
                  order taken, every buffer back after the ``jrel`` pulses
format            FORMAT read back, unused bits dropped, PUTs of large and small objects to
                  every tier under two policies of opposite formats, MIGRATEs into a tier of
                  each format, a MIGRATE of len L and clen 1000 from each format (OK from LZ4,
                  TOO_LARGE from the archive format) and one of the archive format at the
                  largest len whose W fits
clock             staged write, load, increment across bit 32, load in an admission's cycle
reset_access      register accesses from the first cycle after reset
================= =========================================================================

The proof in ``formal/en_tier`` runs en_tier_pool with two pools, a prefetch depth of four,
windows of eight handles (four plus two sets of at most two), two sets of nine slots, four jobs
and allocations of one or two buffers. The window of pool 1 lies at store addresses 8 to 15 and
wraps from 15 back to 8, as every window but the first does in the block. It watches one handle value chosen at reset and proves by
k-induction at depth 6, for runs of any length, that the handle is given to a job from a store
only while it is free in the block and from a set only while it waits there after an abort, moves
back to a store only after an abort, is in its store exactly once while free, is in the waiting
returns exactly once after an abort, is recorded for its job alone while held, and is nowhere in
the block after a release. A second task proves by k-induction at depth 4 that CONS trails the
read pointer, modulo the ring size, by exactly the entries whose beats have not arrived, and that
each pool's count of reads in flight matches the reads not yet answered. The cover task, run to
depth 44, reaches the whole cycle of the handle: the first allocation at step 26, a release at
step 28, an abort of its job at step 29, its move back to the store at step 31, and a job that
takes it straight from a waiting set at step 43.
