Test plan
=========

Top-level tests
---------------

The top-level testbench ``tb_top`` (``dv/tb/``) drives en_top through its two ports only. A
behavioural AXI4 memory answers ``m_axi``, and the register port is driven by tasks. Every test runs
one case of the reference model, which ``dv/model/put_case.py`` writes into the test's build folder
before the simulation (memory image, register program, steps, error ranges and expected results, as
described in ``doc/spec/testdata.rst``).

A test proceeds as follows:

1. The memory image and the error ranges are loaded, and reset is applied from the random initial
   state. Every valid and ready output of both ports is checked low while reset is held.
2. The register program is written, and each response is compared with the model's.
3. The steps are run in order. A write step rings a doorbell or changes a register, a wait step
   reads a register until its masked value matches, a read step reads it once and compares its
   masked value, and a reads step waits until the memory holds a given number of read bursts in
   flight. An idle step lets a number of cycles pass, and head and ring steps check SQ_HEAD and
   RING_ERROR against the SQ reads seen at the memory port.
4. CQ entries are collected by their phase bit as they land in memory, until every expected entry
   has arrived. A SIZE write restarts the collection of its queue at slot 0 with phase 1. When the
   case expects MSI writes, the test then waits for them and for 2,000 cycles more.
5. Every collected CQ entry is compared with the model's entry under its byte mask, and no further
   entry may have been written. Completion times and SQ read counts are compared with
   expect_queues.txt. Every expected byte of memory (shards with their padding, records,
   CQ entries) is compared at its address, and the registers of the expected register list are
   read until they match or a limit of 64 reads is reached.
6. The test passes when every check passed, the memory saw no protocol fault and no gap inside a
   write burst, and neither read nor write bursts outstanding ever passed 64.

A top-level test is added as exactly two pieces: one file ``dv/tb/tests/top_<name>.sv`` and one
line in ``dv/tb/tests.txt``. The file holds the test's ``covers:`` line and its knobs, each knob once,
as the localparams of a package ``tb_test``. READ_CHECK and PERF_WINDOWS may be left out, and they
are then 0. The line names the file with ``test=`` beside
``files=dv/tb/tb_top.f``. The file is not compiled. ``scripts/run_tests.py`` passes every knob to the
testbench as a plusarg (``BUDGET`` as ``+budget=N``, and so on), and ``tb_top`` stops with a fatal
error when one is missing, so every top-level test runs from a single build of ``tb_top`` per
simulator. Plusargs in the line's ``args`` come first and therefore override a knob, which is how
``top_latency_400`` and ``top_latency_1000`` share one test file. A filelist that lists only
``-f dv/tb/tb_top.f`` and one test file is read the same way.

======================= ============================================================================
Knob                    Effect
======================= ============================================================================
BUDGET                  cycle budget; the watchdog ends the test with a fatal error past it
READY_PCT               percentage of cycles with AWREADY, WREADY or ARREADY low (default 10)
LATENCY                 memory latency in cycles (default 120)
JITTER                  extra cycles, drawn per burst from 0 to this value, on top of the latency
RESET_AFTER_CQ          reset once this many CQ entries are seen with bursts still in flight, then
                        run the whole case again from the same image
FIRST_CYCLE             present a doorbell and a register read from the first cycle after reset
SLOW_SOURCE             extra latency for the first source segment of queue 0, slot 0
PERF_TARGET             object bytes per cycle below which the test fails (0 for none, may be a
                        fraction); a negative value reports the rate with no floor
PEAK_MIN                read or write bursts outstanding that the test must reach at least once
                        in one direction, so a test meant to load the memory fails when it does
                        not
READ_CHECK              1 compares the bytes read by decode phase A with ``expect_reads.txt``
                        (see "Phase A reads")
PERF_WINDOWS            1 measures every queue as a window of its own, and PERF_TARGET then
                        applies to each window instead of the whole test
======================= ============================================================================

Memory model
~~~~~~~~~~~~

The memory (``tb_axi_mem``) stores 64-byte lines in an associative array, so only touched lines
take space. Its behaviour is given below.

=========================== =======================================================================
Property                    Behaviour
=========================== =======================================================================
latency                     LATENCY cycles from the address handshake to the first R beat or to
                            B, plus the jitter and the slow region's extra latency, or the
                            latency drawn for a latency range that the burst touches
outstanding                 up to 64 read and 64 write bursts are accepted; more is a fault
ready                       AWREADY, WREADY and ARREADY low in a random READY_PCT percent of cycles
ordering                    responses of one ID in order, IDs chosen at random among those due,
                            R beats of different IDs interleaved
errors                      a burst that touches an error range of its direction answers that
                            range's SLVERR or DECERR on every beat or on B, and writes nothing
reset                       every burst in flight is dropped with the block's reset
=========================== =======================================================================

The memory counts a protocol fault for a burst longer than 16 beats, a size other than 6, a burst
type other than INCR, a start address not on a 64-byte line, a burst crossing 4 KiB, lock, cache or
prot other than 0, 4'b0011 and 0, a W beat without an accepted AW, WLAST on the wrong beat, and
BREADY or RREADY low while a response is offered. A cycle with WVALID low inside a write burst is
counted as a gap.

Tests
~~~~~

================================= ================== ====================================================
Test                              Case               Checks
================================= ================== ====================================================
top_rs42_u4k, _u8k, _u16k         rs42_u*            RS(4,2) at 4, 8 and 16 KiB, objects of 1 byte to
                                                     200,000 bytes
top_rs83_u4k, _u8k, _u16k         rs83_u*            RS(8,3) at the same units
top_rs83_u16k_stress              rs83_u16k          40% ready deassertion and up to 200 cycles of
                                                     jitter give the same bytes
top_sizes                         sizes              objects of 1 byte to 3 MiB + 17
top_sgl                           sgl                unaligned, short and surplus list segments
top_wrr                           wrr                four queues with weights 1, 2, 3 and 0
top_back_to_back                  back_to_back       twelve objects behind one doorbell
top_stripe_edges                  stripe_edges       clen on a stripe boundary, one byte past it and
                                                     64 k + 1 bytes past it
top_replication                   replication        small objects under the replication profile
top_too_large                     too_large          TOO_LARGE on each side of the limit
top_no_buffer                     no_buffer          NO_BUFFER on an empty ring and one buffer short,
                                                     POOL_ERROR on a disabled pool
top_one_pool                      one_pool           six PUTs to one pool past the store depth, the
                                                     first held back by a source 20,000 cycles slow
top_dr2                           dr2                single-block objects back to back, the first
                                                     source 4,000 cycles slower than the rest
top_invalid                       invalid            malformed commands complete INVALID
top_ring_wrap                     ring_wrap          four-entry rings reused, phase flips
top_tiers                         tiers              age selects tier, pool, profile and unit
top_err_source_slverr, _decerr    err_source_*       source read error fails one job, the other
                                                     completes
top_err_list                      err_list           list fetch SLVERR
top_err_short                     err_short          a list shorter than len completes DMA_ERROR
top_err_shard                     err_shard          shard write SLVERR, buffers return
top_err_record                    err_record         record write DECERR
top_err_cq                        err_cq             CQ write SLVERR stops the queue, RING_ERROR five
                                                     cycles after the B response, other queues go on
top_err_sq                        err_sq             SQ fetch DECERR stops the queue, RING_ERROR 12
                                                     cycles after the R beat
top_sq_streams                    sq_streams         a PUT beside six GETs held by slow shard
                                                     reads, and a GET beside eight PUTs held by
                                                     slow free-ring reads, each within its bound
top_sq_error_credit               sq_error_credit    an SQ fetch SLVERR while PUTs hold fifteen job
                                                     slots sets RING_ERROR at once and stops the
                                                     queue's fetch
top_sq_head_reuse                 sq_head_reuse      SQ entries written again once SQ_HEAD has
                                                     passed them, with slow SQ reads
top_reset_mid                     back_to_back       reset with jobs in flight, register reset values,
                                                     then the whole case again
top_reset_first                   rs42_u4k           a doorbell and a read of VERSION from the first
                                                     cycle after reset, then the register checks
                                                     below, then the case
top_perf                          perf               16 objects of 1 MiB of 2:1 data, RS(8,3), 16 KiB
                                                     unit, 10% ready deassertion
top_perf_lrc                      perf_lrc           the objects of top_perf under LRC(12,2,2)
top_perf_raw (DR-16)              perf_raw           incompressible data at RS(12,4); input bytes per
                                                     cycle against the 100 Gb/s link rate of 26
top_size_reset                    size_reset         a SIZE write zeroes the four ring indices, and
                                                     the next commands complete at CQ slots 0 and 1
                                                     with phase 1
top_prod_refill                   prod_refill        PROD doorbells while the refill read of a PUT
                                                     is 3,000 cycles late, the next PUT gets the new
                                                     entries
top_profile_busy                  profile_busy       CFG and COEF writes refused while a PUT using
                                                     the profile runs, taken after it completes
top_msi                           msi                MSI by a count of 3 on one queue and by time on
                                                     another
top_disable_inflight              disable_inflight   a queue disabled with 64 reads of its 1 MiB
                                                     PUTs in flight at a latency of 400 cycles
top_deep                          deep               three 1 MiB objects at a latency of 2,000
                                                     cycles with no ready deassertion, 60 bursts
                                                     outstanding at least once
top_pool_return_sets              pool_return_sets   sixteen PUTs to pool 8 fail on their record
                                                     writes and return 128 buffers, then PUTs to
                                                     pool 0 complete OK and PUTs to pool 8 take
                                                     each of its 192 buffers once
top_cons_refill                   cons_refill        CONS read while refill reads are in flight,
                                                     ring entries written again behind CONS, and
                                                     four PUTs that each get buffers of their own
================================= ================== ====================================================

The register checks of top_reset_first run on queue 9, pool 15, profile 7 and policy 63, which the
case leaves alone. Ring bases and SIZE are refused while queue 9 is enabled, and SQ_TAIL and CQ_HEAD
doorbells beyond its four-entry ring are refused. An SQ entry with opcode 7 completes INVALID with
its cmd_id, sq_index, queue and len, after exactly one read burst (the SQ fetch) and one write burst
(the CQ entry). RING_LO and SIZE of pool 15 are refused while it is enabled and accepted once it is
disabled. Profile and policy fields read back as written. With CLK_INC at one nanosecond per cycle,
the clock read back has advanced by at least 1 and at most the cycles elapsed plus 2.

top_msi follows every write burst to its B response. An MSI is recognised by its address line,
and its beat must strobe the four bytes at the MSI address and carry MSI_DATA there. The n-th MSI
of a queue must be issued after the B responses of at least min(n * count, completions) of its CQ
entries. An MSI that closes a window by time must come no earlier than COAL.time cycles, less 64,
after the oldest CQ entry it covers landed in memory. A queue must send no more MSI writes than
its completions divided by the count, rounded up. An MSI covers every CQ entry whose B response
arrived before it was issued, so one closed by count can cover more entries than the count. At the
end every queue must have that number of writes, or leave fewer than count entries uncovered whose
time window has not yet closed.

In every test tb_top also follows each R beat and B response of AXI ID 0 to en_host and times
RING_ERROR against them, as the en_host specification (Verification) describes.

top_pool_return_sets holds all 16 job slots with PUTs to pool 8, whose record writes answer SLVERR
about 6,000 cycles after their address, so that every job holds its 8 buffers while the store
refills to 64 behind them. Once they have completed DMA_ERROR, pool 8's store holds its 64
refilled buffers and the 128 returned ones, and STATUS shows the stored count saturated at 127.
Three PUTs to pool 0 follow, each rung 2,000 cycles after the completion of the one before, and
must complete OK, because no buffer of another pool can keep an admission from its own. Then 48
PUTs of one 40-byte object under a k = 1 profile with three copies take all 192 buffers of pool 8.
Every copy is the same, so each buffer must hold it wherever the returned buffers lie in the store,
and a buffer given to two jobs would leave another unwritten. STATUS and CONS of pool 8 then read
0 stored, 0 held and 192.

top_cons_refill runs at a memory latency of 200 cycles with up to 400 of jitter. It announces
seven ring entries of pool 7, whose store is empty, and reads CONS while their refill read is in
flight: it must read 0. Once CONS reads 7, entries 7 and 0 to 5 are written with seven new
handles, PROD is set to 6 and CONS must read 7 while the read of entry 7 is in flight. Four
RS(2,1) PUTs then take 12 of the 14 handles in ring order, and the other two stay in the store.

top_disable_inflight rings PUTs of 1 MiB at a latency of 400 cycles, waits until the memory holds
64 read bursts in flight, and clears CTRL.ENABLE. DRAINED must then read clear with the jobs in
flight, and the doorbell for more entries follows. Once DRAINED is set, SQ_HEAD and CQ_TAIL must
read the number of jobs fetched before the disable and no job may be in flight. The queue is
enabled again and the remaining entries complete. The en_host checker asserts that the drain ends
within the bound of REQ-HOST-020, computed from the jobs in flight, their lengths and the latency.

The three top_sq tests hold the admission and fetch paths of en_host against the memory's
latency. top_sq_streams rings six GETs of 20,000 to 24,000-byte RS(4,2) objects on queue 0, whose
shard reads answer 15,000 cycles after the AR, and a 1,000-byte PUT on queue 1 300 cycles later.
The PUT must complete within 2,000 cycles of its doorbell. Once all have completed, pool 1, whose
free-ring reads answer 12,000 cycles after the AR, is enabled with an empty store, eight PUTs into
it are rung on queue 0, and a GET of a 20,000-byte object is rung on queue 1 400 cycles later. The
GET must complete within 4,000 cycles of its doorbell. The PUT takes about 940 cycles and the GET
about 2,430, the same as behind one GET or four PUTs.

top_sq_error_credit rings fifteen PUTs of 100 to 1,990 bytes on queue 0, whose source reads answer
1,500 to 3,000 cycles after the AR. Once JOBS reads 15, queue 1 (SIZE 3) is rung with seven
entries of opcode 7, and the memory answers the read of its first entry with SLVERR. RING_ERROR of
queue 1 must read set in a STATUS read that ends within 40 cycles of the SLVERR beat, and the
memory must see no further read of queue 1's SQ. The en_host document (Ring errors) sets RING_ERROR
12 cycles after the beat when en_dma holds no other beat ahead of it, and the STATUS read that
shows it ends 16 cycles after the beat.

top_sq_head_reuse runs queue 1 with SIZE 2, whose SQ reads answer 200 to 500 cycles after the AR.
Three PUTs are rung, SQ_HEAD is read once all three entries have been read and none answered, and
once SQ_HEAD reads 3 the commands with cmd_id 4, 5 and 6 are written into SQ 3, 0 and 1 and
SQ_TAIL is written with 2. After CQ_HEAD has been written, SQ_HEAD is read again while the three
new entries are unanswered. Every command must complete once, with its own cmd_id.

top_latency_400 and top_latency_1000 run the case of top_perf at latencies of 400 and 1,000 cycles
and report its throughput against 28 input bytes per cycle. The customer's figure applies to the
testbench latency of 120 cycles, so these runs only show how throughput falls with latency.

top_perf prints the input bytes (the sum of the len fields of the CQ entries) divided by the cycles
from the first SQ doorbell to the last CQ entry, and fails below 28 bytes per cycle. top_perf_lrc
runs the same objects under the LRC(12,2,2) test profile with 256 buffers of 144 KiB, against the
same figure.

Throughput windows
~~~~~~~~~~~~~~~~~~

With PERF_WINDOWS set, every queue that completes a command is a window. The window opens at the
first SQ_TAIL write to the queue and closes at its last CQ entry, and its rate is the sum of the
len fields of its CQ entries over those cycles. The case rings each queue only after the CQ of the
previous one is complete, and the test fails when a window opens before the previous window has
closed, because the counts of the two would mix. Each window prints its rate and the bytes that
decode phase A read in it.

Phase A reads
~~~~~~~~~~~~~

The memory counts the beats of every read burst by its AXI ID at the address handshake. Decode
phase A is the only user of ID 9, so its bytes are 64 times the beats of that ID. Every phase A
command reads one whole unit at a 64-byte aligned address, so the count equals the bytes of the
survivor units. For each GET whose erasure set holds a data shard, the model adds the lengths of
the shards of the survivor set in its CQ result (bits 51:32), a parity shard having the length of
data shard 0. It writes the jobs and bytes of each queue to ``expect_reads.txt``.

An early phase A sends stripe 0 a second time when the verify pass then finds a shard that fails
its CRC, and whether an early pass runs depends on the timing. The count is therefore exact only
when every erasure is named and no read fails. ``get_case.py`` writes ``expect_reads.txt`` only for
the cases of ``PHASE_A_COUNTED`` in ``get_cases.py``, and it stops with an error when such a case
holds a command other than a GET, a DMA_ERROR, or a GET whose erasure set differs from its erase
mask. A test with READ_CHECK fails when the file is missing, and READ_CHECK cannot be combined
with RESET_AFTER_CQ, because the count runs from time 0. With READ_CHECK the total over the test
must equal the sum of the file, and with PERF_WINDOWS each window must equal its queue's line.
Every test with a PERF_TARGET prints the phase A bytes of the whole test.

Read-path tests
---------------

The read-path tests run on the same testbench. Their cases are written by
``python3 dv/model/get_case.py --case NAME --out DIR`` from ``dv/tests/cases/get_cases.py``, in
the file formats of the PUT cases. An object is either stored by a PUT of the same case, whose
completion a wait step collects before the GET doorbell, or placed in the memory image as a PUT
would leave it (shards, parity, CRCs and record, in buffers at 0x0000_0002_0000_0000 outside every
pool). The shards and record of a stored object are checked unchanged at the end, except in
top_perf_get. Every GET writes into its own destination area at 0x0000_0000_8000_0000. The area is filled
with 0xC3, and every byte of it that the GET must not write is checked unchanged, so an
UNRECOVERABLE or INVALID GET must leave the whole area as it was. For DATA_CORRUPT and DMA_ERROR
the bytes named by the list are not checked. A SCRUB report buffer is filled with 0x5A and checked
the same way.

Changes to stored objects after the first doorbell are ``poke`` lines of ``steps.txt``
(``poke ADDR MASK DATA``, a 64-byte line in the format of ``mem.txt`` with the changed bytes
masked), which the testbench writes into the memory when the step is reached. A rewritten object is
re-encoded by the model with the profile's current coefficients, so its shards, parity, CRCs and
record change together and only the intended fault remains.

The model fills len and sglcnt of every GET and SCRUB entry (len with the object length, sglcnt 1
for SCRUB), so a command check on those fields cannot make them INVALID. The CQ entry of a GET is
checked in every byte of 0 to 27 except byte 7, with these exceptions: len is not checked for
INVALID, and clen and result are not checked for DMA_ERROR. When the record read itself fails, only
cmd_id, status, phase, sq_index and queue are checked.

A test whose knobs set both RESET_AFTER_CQ and FIRST_CYCLE presents the doorbell and the VERSION
read of FIRST_CYCLE in the first cycle after the mid-run reset as well.

======================== ==================================================================
Test                     Case
======================== ==================================================================
top_get_clean            21 objects PUT under RS(4,2) and RS(8,3) at every unit, RS(16,4),
                         RS(6,0), RS(3,1) and a k = 1 replication profile, from 1 byte to
                         200,000 bytes, including compressed lengths of exactly 2 kU and
                         2 kU + 1 (RS(4,2), 4 KiB) and kU and kU + 1 (RS(8,3), 8 KiB), each
                         read back by a GET through lists of one to many entries at odd
                         addresses, some with surplus entries
top_get_degraded         RS(4,2), RS(8,3) and RS(12,4): 1 to 4 named erasures over data and
                         parity shards, a mask bit above k + m, 1 to 4 shards failing their
                         CRC, and a named erasure beside a failing shard; the CQ result
                         carries the erasure set
top_get_unrecoverable    m + 1 shards lost by CRC, by name or both, including RS(6,0) with one
                         failing shard; UNRECOVERABLE with the destination unchanged, and the
                         next GET completes OK
top_get_reload (DR-4)    degraded GETs of an RS(8,3) and an RS(4,2) object, with CFG and COEF
                         writes to the RS(8,3) profile refused while its GET has verify reads in
                         flight; the profiles reloaded with the Cauchy matrix of x_r = 100 + r
                         and y_j = j and the parity and record rewritten, then the same GETs
                         again
top_get_profile_busy     CFG and COEF writes to an RS(8,3) profile as soon as JOBS shows a
                         degraded GET of it, before its record is read: refused, and the GET
                         and a second one complete OK
top_get_corrupt          reserved header bits, the raw flag on a compressed block, match offset
                         0 and 65,535, a payload three bytes short, a block CRC, five bytes
                         past the last payload, a record len ten bytes short, and a parity
                         unit changed with its CRC under a named data erasure: DATA_CORRUPT,
                         each followed by a good GET; then seven records that fail their checks
                         (version, k, m, unit code, len, clen, profile): INVALID
top_get_dma_err          SLVERR on a data shard and DECERR on a parity shard read, DECERR and
                         SLVERR on destination writes, SLVERR on the destination list, and a
                         list shorter than len: DMA_ERROR, each followed by a good GET; a named
                         shard whose lines answer SLVERR is not read, so that GET completes OK
top_get_reset            reset during a degraded 400,000-byte GET, after the GET before it
                         completed, with the first-cycle accesses, then the whole case again
                         with a PUT and a degraded GET of the new object
top_get_mixed            GETs on queues 1 and 2 and two SCRUBs of objects with a corrupt parity
                         unit on queue 2 beside PUTs on queue 0, then GETs of those PUTs on queue
                         3 beside more PUTs, at 30% ready deassertion, a latency of 200 cycles
                         and up to 100 cycles of jitter
top_drain_get            fifteen GETs of four objects of 90 to 120 KB of 2:1 data, RS(8,3) at
                         16 KiB, rung together on queues 1 to 3, then a GET on queue 0 200
                         cycles later, whose queue is drained 20 cycles after its fetch while
                         the GET waits behind the others in en_get, at a latency of 61 cycles,
                         and en_host_chk requires the drain to end within the bound of
                         REQ-HOST-020
top_scrub                a clean object, a corrupt parity unit, a corrupt data unit, four
                         failing stripes with room for two report entries, three shards failing
                         their CRC, and RS(8,3) with a corrupt padding byte and parity byte in
                         the short last stripe
top_perf_get (DR-6, 8)   the 16 objects of top_perf stored as RS(8,3) at 16 KiB and read back
                         behind one doorbell with data shards 0 and 5 erased by name
top_perf_lrc_get         the 16 objects of top_perf stored as LRC(12,2,2) at 16 KiB, read back
                         on queue 1 with data shard 0 erased by name, then on queue 2 with data
                         shards 0 and 6 erased, each queue a window with its phase A reads
                         counted
top_perf_lrc_reads       the first object of top_perf stored as LRC(12,2,2) and as RS(12,4),
                         each read back with data shard 0 and with data shards 0 and 6 erased,
                         one GET per queue and window, with the phase A reads counted
top_migrate_degraded     a 600,000-byte object from RS(8,3) at 16 KiB into RS(4,2) at 4 KiB
(DR-1)                   with two data shards failing their CRC and a third named in the erase
                         mask, an RS(4,2) object into RS(8,3) with a failing parity shard and a
                         named data shard, and one whose tier is unchanged, beside four PUTs;
                         then a GET of each new record
top_migrate_too_large    1.5 MiB of random bytes from RS(8,3) into RS(4,2) with 256 KiB
(DR-13)                  buffers: TOO_LARGE with the old record and shards unchanged, then a
                         MIGRATE that fits and a GET of its new record
top_migrate_shard_error  SLVERR on the last line of the last new parity shard: DMA_ERROR, the new
(DR-14)                  record unwritten, pool 1 holding no buffer; then a good MIGRATE into
                         another pool and GETs of the old and new records
top_migrate_unrecover    four MIGRATEs of RS(4,2) objects with three failing shards toward
(DR-15)                  RS(12,4): UNRECOVERABLE, then two PUTs that take the new pool's buffers
                         in store order
top_migrate_corrupt      a data shard failing its CRC and parity row 0 changed with its CRC:
(DR-4)                   DATA_CORRUPT with the old placement intact, then a good MIGRATE and a
                         GET of its new record
top_lrc_get              a PUT of an LRC(12,2,2) object (record byte 33 holds 2) and a short
                         one that fills only data shards 0 to 2, read back clean, with each
                         data shard lost by name and by a failing CRC (6 units in the
                         survivor set), with two lost in one group and in two groups, a lost
                         local parity beside a data shard of its group, three and four
                         erasures that complete OK, E = {0, 1, 14, 15} and {6, 7, 8, 14}
                         (UNRECOVERABLE, too few rows) and five erasures, beside RS(8,3)
                         GETs whose survivor sets are the k lowest-index shards outside E
top_lrc_rewrite (LR-2)   an RS(16,4) PUT and degraded GET under profile 2, which is then
                         rewritten as LRC(12,2,2) with columns 12 to 15 left as they were
                         and read back; a PUT and a GET with E = {3} that completes OK with
                         survivor set {0, 1, 2, 4, 5, 12}; CFG then written with l = 1, and a
                         GET, a MIGRATE and a SCRUB of the object and a GET of the RS(16,4)
                         object complete INVALID; a PUT to a profile with l above m completes
                         INVALID
top_lrc_singular (LR-4)  a GET and a MIGRATE of an LRC(12,2,2) object with E = {0, 1, 6, 7}
                         and a GET with E = {2, 8, 11, 12}: SINGULAR, the destination and the
                         new record's area unchanged; E = {0, 1, 6} (a zero first pivot)
                         completes OK; a MIGRATE into RS(8,3) whose pool holds exactly one
                         placement then completes OK on the buffers the singular MIGRATE gave
                         back, and its new record reads back
top_lrc_profile_busy     CFG writes that change only l and COEF writes to an LRC(12,2,2)
(LR-1)                   profile once JOBS shows a degraded GET of it and again once its
                         shard reads are in flight: refused, the registers read unchanged and
                         the GET completes OK; l changed while idle makes the next GET
                         INVALID, and with l restored a GET completes OK
top_lrc_scrub            SCRUB of LRC(12,2,2) objects with a corrupt data unit (its local
                         row and both global rows fail), a corrupt local parity unit in a
                         last stripe whose second group holds no data, a corrupt global
                         parity unit, two failing stripes with room for one report entry,
                         and the clean object of a PUT whose record holds l = 2
top_lrc_migrate          a PUT under RS(8,3) at 16 KiB MIGRATEd to LRC(12,2,2) at 4 KiB
                         with data shard 2 named and back with data shard 4 named (a local
                         repair), ending with the shards and CRCs of the PUT; three
                         LRC(12,2,2) objects MIGRATEd to RS(8,3) with E = {9}, a data shard
                         failing its CRC, and E = {0, 6} beside a failing global parity
                         shard; every new record holds the l of its profile, then GETs of
                         the new records and of the LRC record with E = {7, 13}
top_lrc_reset            reset at the first completion, that of a 300,000-byte PUT into the
                         LRC(12,2,2) tier, while a local repair GET is in its rebuild and a
                         GET with E = {0, 1} and a failing local parity shard, a short PUT
                         and a MIGRATE out of the LRC tier are in flight, with the
                         first-cycle accesses; then the whole case again, with GETs of the
                         new records
top_lrc_dma              SLVERR on a survivor line of stripe 0 under a local repair (read
                         by the early phase A and the verify pass) and DECERR on another,
                         each with a local repair GET behind it; SLVERR on the named shard
                         (not read, so OK), DECERR on a data shard outside the survivor
                         set, SLVERR on a global parity shard of a global repair and on a
                         local parity shard under a SCRUB: DMA_ERROR where read, each
                         followed by good GETs
======================== ==================================================================

Every MIGRATE writes its new record into its own
area filled with 0xA5, which must read unchanged unless the MIGRATE completes OK. The CQ entry of an
OK MIGRATE is checked in full. For UNCHANGED the result is not checked, for TOO_LARGE, NO_BUFFER,
POOL_ERROR and INVALID bytes 8 to 23 must be zero, and for UNRECOVERABLE, DMA_ERROR and
DATA_CORRUPT only cmd_id, status, phase, sq_index and queue are checked. The objects of these tests
lose shards by CRC failures, and in top_migrate_degraded also by named erasures in the erase field,
which a MIGRATE's verify pass takes as a GET's does.

The top_lrc tests check the survivor set in the CQ entry of every GET. The testbench does not count
the units that phase A reads, so the rule that a rebuild reads only its survivor set is checked by
get_ctl_lrc (en_get document) and not at the top level.

top_perf_get prints the sum of the len fields of the CQ entries divided by the cycles from the GET
doorbell to the last CQ entry, and fails below 24 bytes per cycle. top_perf_lrc_get fails when
either of its two windows is below 24 bytes per cycle. top_perf_lrc_reads has no target, and it
gives the phase A bytes of one GET under each profile and erasure set for the README's results.

Constrained-random tests
------------------------

top_random_1 to top_random_3 mix PUT, GET, SCRUB and MIGRATE on five queues in three passes, each
pass rung once the one before has completed, with AXI errors on sources, shards, records, lists and
destinations. The second pass reads back and migrates what the first one wrote, and the third reads
back what the second wrote. GET and MIGRATE both set the erase mask. The case is built three times,
and each build learns from the model run of the one before which written records read back valid.
A record that did not is still read one time in eight, and otherwise a valid record written through
the same queue is read in its place, so the number of reads stays as drawn. The case generator fails
when one completion in twenty or more is INVALID.

In top_random_1, top_random_2 and top_arc_random_2 two of the seven drawn profiles are replaced by
locally repairable ones, one of them LRC(12,2,2) and the other drawn from LRC(12,2,2), (8,2,2),
(6,3,1), (16,2,2), (10,2,1), (4,1,2) and (9,3,1) (k, local rows, global rows), each built as the
test data document defines. The slots are drawn, so the two can fall on one profile. top_random_3
and top_arc_random_1 keep the Reed-Solomon profiles of release 1.1. The three changed cases together
took as many cycles as before (867,841 against 878,713), while the same change to top_random_3
drew its large object under RS(2,1) and took 516,867 cycles instead of 188,378.

top_random_reset resets the block after the first completion, with a PUT, a GET with a named
erasure, a SCRUB and a MIGRATE with a named erasure on four queues. The testbench counts the SQ
entries fetched on each queue from the read bursts into the ring, and at the reset it requires
every queue of expect_reset.txt to have more entries fetched than completed. The whole case then
runs again from the same image.

Archive format tests
--------------------

The archive tests run the calls of the tests above on tier entries with FORMAT set. Their cases
come from the same model, which codes and decodes every block as the archive format document
defines, so every shard, record and CQ entry is predicted.

================================== ================================================================
Test                               Contents
================================== ================================================================
top_arc_get                        archive PUTs read back clean, with two data shards named, with
                                   data shards failing their CRC, and with rejected blocks
top_arc_migrate                    MIGRATE from an LZ4 tier to an archive tier and back, with shards
                                   byte-identical to the original PUT, and between two archive tiers
top_arc_scrub                      SCRUB of archive objects
top_arc_dma                        a DMA error inside a block of an archive PUT, of archive GETs (a
                                   shard read and a destination write) and of a MIGRATE in each
                                   direction, with the PUT and each MIGRATE then repeated cleanly
top_arc_drain                      a MIGRATE into an archive tier with m + 1 CRC failures followed by
                                   PUTs, and an SLVERR in a MIGRATE's verify pass followed by PUTs
                                   (AR-1)
top_arc_stripe_edges               objects whose stored length after coding ends exactly on a stripe
                                   boundary and one byte past it
top_arc_reset                      reset in mid-traffic with archive traffic, then a doorbell and a
                                   register access in the first cycle after reset
top_arc_random_1, _2               constrained-random traffic over archive and LZ4 tiers
top_lrc_arc                        PUTs into an LRC(12,2,2) archive tier at 4 and 8 KiB, read back
                                   with E = {2}, {0, 7}, {0, 1} beside a data shard failing its
                                   CRC, {5, 12}, the only data unit of a 700-byte object lost, and
                                   a stored archive object with E = {10}
top_perf_arc                       the 16 objects of top_perf into archive tiers, at least 14 input
                                   bytes per cycle
top_perf_arc_get                   the same objects stored in the archive format, read back with two
                                   data shards erased, at least 12 output bytes per cycle
top_perf_arc_migrate_in, _out      four of those objects migrated into and out of an archive tier,
                                   with the rate reported and no floor
================================== ================================================================

The unit testbenches of en_hfc and en_hfd count the cover points of the archive format, and each
test fails when a point that its ``+cover`` plusarg names is not hit: a class of one symbol and of
none (hfc_classes), the 11-bit limit reached (hfc_limit), a block kept in its source form
(hfc_forms), a passing block waiting behind a coded one (hfc_behind, hfd_mixed), an abort in
mid-block (hfc_abort, hfd_abort), a bad framing header (hfc_framing, hfd_framing) and every
rejection kind of en_hfd (hfd_reject).

Cover points
------------

``tb_top`` holds the cover points below as ``cover property`` statements on its ports and on the
events it collects. They run in the simulator with every test, and ``make coverage`` reports each
one as hit or not hit over all tests and fails when one is never hit, unless ``COVER_KNOWN`` in
``scripts/coverage.py`` names it with its reason.

======================= ========================================================================
Cover point             Event
======================= ========================================================================
cp_status_ok to         a CQ entry with that status, one point for each of the ten statuses
cp_status_singular      (ok, invalid, too_large, no_buffer, pool_error, dma_error,
                        unrecoverable, data_corrupt, unchanged, singular)
cp_cq_wrap              a CQ entry written with phase 0, after its ring has wrapped
cp_msi                  an MSI write
cp_reset_busy           a reset with bursts in flight (RESET_AFTER_CQ)
cp_read_burst_16        a read burst of 16 beats accepted
cp_write_burst_16       a write burst of 16 beats accepted
cp_read_error           a read beat answered SLVERR or DECERR
cp_write_error          a write answered SLVERR or DECERR
cp_reads_64             64 read bursts outstanding at the memory
cp_register_refused     a register write answered SLVERR
======================= ========================================================================

The bound checker of en_get_plan holds the cover points of the repair plan, each on a result that
is taken and, but for cp_plan_too_few, not unrecoverable. It is bound in tb_top, in the testbench
of en_get_ctl and in that of en_get_plan, and ``make coverage`` counts a point hit in any of them.

======================= ========================================================================
Cover point             Event
======================= ========================================================================
cp_plan_local           a row chosen in step 1
cp_plan_solve           a row chosen in step 2
cp_plan_tie             two usable local rows that each hold exactly one erased data shard, the
                        same shard, so the lower row repairs it
cp_plan_skip            a usable row left out of step 2 because its support holds no shard left
                        over
cp_plan_too_few         an unrecoverable plan, too few rows for the shards left over
cp_plan_small           a rebuild whose survivor set holds fewer than k shards
======================= ========================================================================

Coverage
--------

``make coverage`` (``scripts/coverage.py``) builds every testbench of ``dv/**/tests.txt`` once under
Verilator with line coverage, user coverage and assertions, and runs every unit and top-level test
but the five throughput runs that ``LEFT_OUT`` names (see the verification document) from that
build with its own seed, a random initial state (``+verilator+rand+reset+2``) and the
same plusargs as ``make test``. All top-level tests run from one build of ``tb_top``, with their
knobs as plusargs. A failing test, a testbench that does not build or a test without coverage data
fails the run. The data of the passing tests is merged and reported per unit of ``rtl/``:
Verilator's line points on an arm of an if or case statement are counted as branches, the others
as lines. The run fails below 90% of the lines or of the branches of the RTL, and when a cover
point is never hit unless ``COVER_KNOWN`` names it with its reason. It writes the report to
``build/coverage/report.txt``, every point never reached with its source line to
``build/coverage/missed.txt``. The object files are removed once a testbench is linked, and a
passing test keeps only its log and its data, because together they would take several gigabytes.
``scripts/coverage.py --report`` reports again on the data of the runs that exist, and test names
given as arguments restrict the report to those tests.

Only code that is not shipped or cannot run in simulation is left out, each with its reason:

================================== ================================================================
Left out                           Reason
================================== ================================================================
``dv/``                            testbenches, checkers and the simulation models of the RAM
                                   macros, none of which is shipped
``zero_matrix`` (en_crc32c_adv),   functions that only compute localparams, so they run during
``fold_matrix`` (en_crc32c_fold)   elaboration and never in simulation
``dv/checkers/en_tier_pool_chk``   not built under Verilator, which refuses a constant assigned to
                                   an unpacked array; it still runs in the simulator
``dv/checkers/en_rst_sync_chk``    not built under Verilator, which checks its deferred assertion
                                   as an immediate one, so it fires on the time-zero glitch before
                                   the asynchronous reset reaches the output; it still runs in the
                                   simulator
================================== ================================================================

Verilation, compilation and simulation are make jobs of the one pool of the CI command (see "CI
run time" in the verification document). Each testbench is verilated and compiled in one job, and
Verilator's run-time library is compiled once and linked into every testbench. The runs start once
every build has ended, longest first by ``scripts/seconds.txt``.

Generated code is compiled at ``-O1``, cold code at ``-O0`` and the run-time library at ``-O1``. A
generated file that holds a function of over 40,000 lines is compiled at ``-O0`` as well. A
testbench whose register tasks are all inlined into its initial block gives such a function
(``tb_en_host`` and ``tb_en_tier``), on which gcc spent over six minutes at ``-O1`` and under a
minute at ``-O0``.

Under Verilator every variable starts at a random two-state value, so a reset that is low from the
start gives the flops behind it no edge, and they hold their random value until the first clock
edge. A testbench therefore drives its reset from high to low, and ``tb_top`` holds the output of
the reset synchronizer high under Verilator until the reset input has fallen.

``make test`` runs most tests in the simulator, where the checkers' sequence operators are checked
in full. The tests of ``dv/coverage.txt`` and those marked ``sim=verilator`` run once under
Verilator, and that one run gives their result in ``make test`` and their data in
``make coverage``.
