Verification
============

The block is verified at three levels. Each unit has a self-checking testbench, the top level has a
testbench that runs PUT commands through en_top against a behavioural AXI4 memory, and SymbiYosys
proves the ordering and ownership properties at small sizes. Expected values come from the
transaction-level reference model in ``dv/model/`` and from independent libraries (lz4, galois,
crc32c), never from the design. The reference model and the top-level tests are written from the
specification without reading the RTL.

Running the tests
-----------------

``make test`` regenerates the requirement-to-test matrix (``doc/req_matrix.rst``) and fails when a
requirement of a built feature has no test. It then checks the register header, runs the model's
self-test, and runs every test listed in a ``tests.txt`` under ``dv/``. The runner
(``scripts/run_tests.py``) starts each simulation from a random register state drawn from the
test's fixed seed, with every bound checker active, and a test passes only when the simulator exits
cleanly and the test printed ``TEST PASSED``. Every testbench holds a cycle watchdog that fails the
test when it runs past its cycle budget. A test marked ``known=`` in its list is a known issue: it
is run and reported, and does not fail the run. Each test is a make job of its own (see "CI run
time"); ``scripts/run_tests.py NAME`` runs tests one after another outside make, in the simulator.

Each test is simulated once in a run of ``make test`` and ``make coverage``. Most run in the
simulator. The tests of ``dv/coverage.txt`` and the tests whose line says ``sim=verilator`` run
only under the Verilator build of their testbench that ``make coverage`` compiles, with the same
seed, random initial state, plusargs, bound checkers and self-checks, and that one run gives their
result in ``make test`` and, for the tests of the list, their coverage data. The runner refuses a
list that leaves a testbench without a test in the simulator, and the gate-level runs and the
mutant rows run in the simulator only.

========================= ===== =====================================================================
Where                     Tests Which
========================= ===== =====================================================================
simulator                 208   every unit test not on the coverage list, the second seeds of the
                                three testbenches that hold one test, and 63 top-level tests: the
                                throughput, latency and constrained-random runs, the reset and
                                gate-level cases, every top-level test that took more than
                                about 23 s in the simulator, and top_pool_return_sets and
                                top_cons_refill, whose handle ownership is checked by
                                en_tier_pool_chk, which Verilator does not build
Verilator, coverage list  58    the 46 unit tests and 12 top-level tests of ``dv/coverage.txt``
Verilator, marked         23    short top-level tests marked ``sim=verilator`` in
                                ``dv/tb/tests.txt`` (top_invalid, the top_err_* cases, the
                                top_rs42_* and top_rs83_* layouts and others)
========================= ===== =====================================================================

The long top-level runs stay in the simulator because they run several times faster there. On one
CPU of the 8-core machine, top_perf took 72 s in the simulator and 260 s under the coverage build of
tb_top, and top_perf_get 85 s and 290 s of CPU. A short top-level test runs about twice as fast
under Verilator, because the simulator loads an image of several hundred megabytes for each run:
in the two-core CI run of 20d91ab, top_no_buffer took 6.4 s in the simulator and 2.7 s under
Verilator, and top_ring_wrap 11.9 s and 5.2 s. The 24 marked tests took 400 s in the simulator in
that run and 245 s under Verilator in a two-core run of them alone (one of them, top_get_reset,
has since moved to the coverage list). Only top_get_reset of the reset cases runs under
Verilator, because the coverage list holds it. The other reset cases and the gate-level cases stay
in the simulator, because Verilator's two-state
start holds the reset synchronizer's output high for the first two time units (see the known
issues).

The throughput figures are cycle counts, so both simulators give them. A target is met by the run
that CI makes, which is the simulator's for every throughput run:

============ ======================== ======================== ============================
Test         Simulator                Verilator                Target
============ ======================== ======================== ============================
top_perf     541,614 cycles, 30.98    541,624 cycles, 30.98    at least 28 input bytes per
             input bytes per cycle    input bytes per cycle    cycle
top_perf_get 595,010 cycles, 28.20    594,928 cycles, 28.20    at least 24 output bytes per
             output bytes per cycle   output bytes per cycle   cycle
============ ======================== ======================== ============================

The two differ because each simulator draws the ready deassertion of the memory from its own
random generator. Each was run once on 20d91ab, before the ARC_BUSY register, which these runs do
not read.

======================== ======== ================================================================
Level                    Tests    Contents
======================== ======== ================================================================
common library           15       RAM wrappers (flop and macro builds), FIFO, CRC32C against the
                                  crc32c package, all GF(2^8) products against galois, arbiters,
                                  one-hot select, packer, realigner, register slice
en_host                  17       register map and context RAM, doorbells, WRR, CQ order and
                                  phase, full rings and job table, drain, MSI and coalescing, MSI
                                  context reads behind fetches, ring errors, INVALID, read-path
                                  routing, PUT and read-path streams held apart, SQ fetch and CQ
                                  write errors while the queue is fetched, SQ_HEAD with fetches
                                  in flight
en_dma                   14       random clients against an AXI4 memory with reordering, errors,
                                  interleaving, deep and slow memories, throughput, 64 read slots,
                                  a client that holds its credit, both list walker ports under
                                  contention and with 1-byte and 16-byte entries
en_tier                  22       tier rule, admission checks, pools, refill, aborts into full
                                  stores, admissions that find no free return set, CONS with
                                  late refill reads, clock, MIGRATE admission, TOO_LARGE on clen,
                                  arbitration with PUT, the FORMAT bit in plans and MIGRATE
                                  results
en_split, en_merge       11       block cutting against a model, merge order with blocks finishing
                                  out of order (DR-2), backpressure
en_lzc                   16       corpus, short blocks, runs, DR-10, DR-11, DR-12, bubbles and
                                  backpressure, write buffer collisions, cycles per block of every
                                  kind of data, streamed literal runs, raw blocks beside the next
                                  block; every block compared with the model and decoded by the
                                  lz4 library
en_lzd                   15       blocks from the lz4 library over the corpus and the 2:1
                                  generator, every offset 1 to 64 at every lane, length edges,
                                  every malformed case followed by a good block, random
                                  corruption, backpressure, held output, resets, rate
en_stripe, en_rs         18       layout, parity against galois, CRCs and record for RS(4,2) to
                                  RS(16,4), k = 1 and LRC(12,2,2) with l in the record, DR-7
                                  edges, coefficient writes while busy, the l field and the row
                                  supports, rebuilds from the survivor sets of the repair plan,
                                  a stalled write client, rebuild of 1 to 4 erasures and check
                                  against galois, row exchanges in the inverter, singular matrices
                                  of a non-Cauchy profile, the inverse table over all 256 inputs,
                                  inverse cache and profile reload, bank borrowing by role,
                                  MIGRATE objects
en_get                   34       repair plan over 12,595 cases, control part against a memory
                                  model (record, verify, early
                                  phase A, its restart and its bank wait, skipped early starts,
                                  singular results, phases, scrub and its report write errors,
                                  record and request faults, empty shards, overlap of jobs,
                                  LRC objects with the plan's survivor sets),
                                  output part with stand-in engines (parsing, order, faults,
                                  destination alignment and write errors, a slow destination,
                                  rate), en_hfd in its place with objects coded by the model
en_hfc                   16       fill side against the model (classes, histograms, codes of one,
                                  none and 256 symbols, the 11-bit limit, sort ties), whole unit
                                  against the model with every output block decoded again by the
                                  second decoder and the lz4 library, forms kept and coded, blocks
                                  already archived, bad framing, aborts, MIGRATE objects between
                                  PUTs, a passing block behind a coded one, pass-through and rate
en_hfd                   13       tables and symbol decoders (codes, kinds 3 to 5, 7 and 8, flush,
                                  rate), whole unit against the model: round trips, a block of
                                  every rejection kind, 1,000 random payloads under a valid
                                  header within the cycle bound, mixed objects, framing, aborts
                                  and rate
top level                98       the cases of ``doc/spec/testplan.rst``: PUT, GET, SCRUB and
                                  MIGRATE with errors, resets and the throughput runs, SQ
                                  streams, ring errors and ring reuse at slow memories, return
                                  sets after aborts, drains behind GETs,
                                  constrained-random traffic over all four calls, the same for
                                  archive tiers (PUT, GET clean, degraded and with CRC failures,
                                  MIGRATE in both directions and between archive tiers, SCRUB,
                                  DMA errors, AR-1's drain cases, stripe edges after coding,
                                  reset, random traffic, throughput), the same for LRC profiles
                                  (GETs of every single and many multiple erasures, SINGULAR and
                                  UNRECOVERABLE plans, a rewritten profile, CFG writes to a
                                  profile in use, overlapping local rows, SCRUB, MIGRATE, an
                                  archive tier, reset, DMA errors, throughput and the reads of
                                  phase A), and the gate-level cases
======================== ======== ================================================================

Every top-level test runs from one build of the top-level testbench, and takes its settings as
plusargs from its test file under ``dv/tb/tests/``. Each expectation file the model writes ends in
a count line, and a reader of the testbench fails the test on a missing or empty file, a line that
does not parse, or a count that does not match. One test fails and is marked known (top_latency_1000,
which has no customer target). The known-issues document lists it.

Proofs
------

``make formal`` runs every proof under ``formal/``, each task of an .sby file as a make job of its
own (see "CI run time" below), and fails on a proof that ends in anything but PASS or runs past ten
minutes of wall time. Each proof property is an immediate assertion in a formal wrapper and, but
for those of the en_tier task cons, is also written as a concurrent assertion in the unit's bound
checker, so it runs in every simulation too. In the en_rs proofs the inverter's singular flag is a
free input, which over-approximates the design, so the inverter itself is checked only in
simulation, and the room of the check-result buffer is proved only to the bounded depth.

The en_tier proof is inductive. Its wrapper follows one buffer and also asserts the invariants that
tie the window pointers and counts, the return counts, the refill tags, arrivals and lanes, the job
and set records, both stages of the allocation and the mover to each other, and the bound checker
holds those of the design as concurrent assertions. The wrapper's buffer totals were widened from 3
to 8 bits for this proof, because eight copies of the followed buffer counted as none in the earlier
bounded runs. Allocations are of one or two buffers, which still leave a set fewer, as many and
more waiting handles than a job needs, and keep the prove task well inside the limit of a proof
run (see the known issues). The task cons proves by k-induction at depth 4 that CONS trails the
read pointer by exactly the entries whose beats have not arrived and that each pool's count of
reads in flight matches the reads not yet answered. In simulation tier_cons_late and
top_cons_refill check CONS against the reads in flight. The cover run, to depth 44, reaches an
allocation, a release, an abort, a move back to the store and a take of a returned buffer, the last
at step 43. A copy in which an abort does not return a job's buffers fails the induction.

The en_hfc and en_hfd proofs keep the RTL of the framing, the queues, the buffer records, the
sequencing and the drain of en_hfc, and of the framing, the block records, the output order, the
replay and the packer of en_hfd. The code side and the encoder of en_hfc, and the descriptor read,
the stream readers, the decoders and the rebuild of en_hfd, are replaced by models of their
handshakes in the proof folders, and the block and output buffers by a RAM model that keeps the
first byte of each of its first 16 words. Each task is one case of two objects of at most two
blocks with 1 to 40 payload bytes, fixed when the wrapper is elaborated, while the timing of every
handshake is free and every model waits a free 0 to 2 cycles at each step. Every payload byte of a
block holds the block's tag, from which the models take their results: parse, keep and the two
stream lengths of a coded candidate in en_hfc, and the outcome, kind, form and n of an archive block
in en_hfd. The RAM model is exact for such payloads. Objects of a format bit of 1 arrive in full
words but the last, and the other objects of en_hfc in words of a free 1 to 32 bytes.

The wrapper works out the expected output of its case and checks every output word for its
object, port or user, job, byte count and ``last``, the clen of the last word and one byte position
of each object chosen freely at reset. In en_hfd it also checks that ``bad`` and ``rej`` mark
exactly the last word of each bad block and that this word holds no other block. In en_hfc an object
may be read only after its plan and the whole object of every older plan. The liveness property is
bounded: while the output of the oldest object still to leave is ready and that object is planned
and taken whole or offered, a word is taken or leaves within STALL_MAX cycles (8 in the pass task
of en_hfc, 16 in en_hfd and 40 in the other tasks of en_hfc). The bound of 40 exceeds the depth of
the coded, framing and abort tasks, so those three do not check it.

The cover c_case_end of each wrapper marks the last word of the case's second object. Its cycle
in the fastest run of the case (every go and ready high, every model step taken at once) is the
case end below, found by a simulation of the wrapper in that run. A bounded run that reaches one
cycle past that end has seen every block of the case delivered and the object's end in at least
one run, and every run up to its depth. Bounded runs with the cover turned into an assertion
confirmed the relation: the pass task of en_hfc failed it at depth 12 and passed at depth 11, and
the decode task of en_hfd failed it at depth 25.

============== ============================================================ ========= ====== ======
Task           Case                                                         Depth     Case   CPU
                                                                                      end
============== ============================================================ ========= ====== ======
en_hfc_coded   PUT: a coded block of 1 byte, then an archive block of 1     33        57     282 s
               byte that waits behind it; PUT: an archive block
en_hfc_framing PUT: a block of 1 byte that does not parse, then a header of 22        21     86 s
               a stored length over 65,536 and 2 bytes; PUT cut inside its
               first header
en_hfc_abort   MIGRATE: a raw block to be coded, cut after 20 of its 36     22        21     114 s
               bytes; PUT: an archive block
en_hfc_pass    MIGRATE and PUT with a format bit of 0, 18 and 10 bytes, the 12        11     42 s
               PUT cut inside its block
en_hfc_silent  MIGRATE plan whose object never comes, then a PUT            unbounded -      47 s
                                                                            (PDR)
en_hfd_decode  a decoded block, then a passing block; a passing block       25        24     55 s
en_hfd_fault   a block that fails while decoded, then one whose stream      28        27     76 s
               lengths disagree; a passing block
en_hfd_reject  a block rejected by its descriptor, then a bad header and 2  33        32     342 s
               bytes; an archive block cut after 2 of its 3 bytes
en_hfd_pass    an object with decode 0 holding an archive block; an archive 23        22     61 s
               block of 1 byte (kind 6)
============== ============================================================ ========= ====== ======

Every task but silent is a bounded run of abc bmc3, and in coded and reject ABC first resynthesizes
the model (see "Proof engines" under "CI run time"). The CPU figures were measured with plain bmc3
in every task, as the seconds of one core from ``python3 scripts/run_formal.py --run NAME`` under
``taskset``, one task on each of two cores of the shared machine, 1,105 s for the nine tasks. The
decode task of the earlier set was split into decode and fault, because its second object, the two
blocks that fail, moved the end of its case from cycle 22 to cycle 39, and the payloads were cut to
1 to 4 bytes where the feature did not need more. The silent task is proved by PDR: no word of
either object is taken or emitted.

The coded task stops short of its case. Its coded block leaves from cycle 29 and its drain takes 22
cycles (10 head words, one per stream word and one per empty stream), so the case ends at cycle 57
at the earliest. Each frame of the bounded run past 30 cost 25 to 60 s of one core with plain bmc3, and the run
reached frame 32 after 240 s, so depth 33 is what the 400 s per task and the 1,200 s of the coders'
proofs allow. It checks the first words of the coded block and everything ahead of it. en_hfc_coded
is therefore a bounded proof to depth 33 of its 58-cycle case, and a bounded proof with its depth
stated is what the requirements ask for. The rest of the coded block, the block behind it and the
second object are checked in simulation only, by the tests that catch a dropped stream word below
(doc/known_issues.rst). PDR ran for 7 minutes on the pass task of the earlier set without closing
it, and a run of the coded task with every model wait removed was no faster.

A copy of the RTL with one planted fault failed each task, run once by hand and not kept: a drain
that takes a block ticket without its command (coded, a_obj_clen), every pass segment ended at its
first word (framing, a_obj_order), a cut block that counts its padding as received (abort,
a_obj_end), MIGRATE data taken from ``obj`` (pass, a_obj_stream), ``obj_ready`` without the order
head's source (silent, a_read_order), ``last`` on every decoded block (decode, a_obj_end), ``bad``
never set on a word from the packer (fault, a_bad), ``last`` on every replayed block (reject,
a_obj_end) and no ``last`` on passing words (pass of en_hfd, a_obj_end). Three other faults passed
their task and were replaced: a stored length over 65,536 taken as a coded candidate (framing) and
``bad`` never set on a replayed word (fault), whose reasons were not followed up, and a frame count
that includes the padding (abort), which the recorded length of the block does not use. For the
bounded liveness property, a copy that never selects the pass words failed a_no_stall in the pass
task of en_hfd at step 21, and a copy whose framing never takes a word of a format bit of 0 passed
the pass task of en_hfc, so a stall does not reach its bound of 8 within the depth of 12.

In the simulator, a cut block taken as whole failed a_obj_stream of en_hfc_chk (hfc_abort), ``last``
at the end of every pass segment its a_obj_end (hfc_archived), and a drain that never reads an
output buffer its a_no_stall (hfc_rate). The fault of the old decode task failed a_obj_stream of
en_hfd_chk (hfd_mixed), the one of the reject task its a_obj_end (hfd_reject), and a buffer of a
decoded block never released its a_no_stall (hfd_rate, with the testbench's own hang limit of 50,000
cycles raised in the copy). These simulator runs were not repeated with the new cases.

A copy whose coded block drops its last stream word fails a_obj_stream of the coded task only at
step 38, so the task at depth 33 does not catch it. That copy was not kept, so the fault was made
again in the drain for the simulator: the drain still reads the last word of a coded block and ends
the block on it, but does not pass that word to its output queue (en_hfc_drain.v line 131,
``drain_rd_s1 <= rd_block || (rd_out && !drain_final);`` in place of ``drain_rd_s1 <= rd_block ||
rd_out;``). The word that carries ``last`` goes with it when the coded block ends its object. In the
coded task this copy fails a_obj_stream at step 53 of the fastest run, found by a bounded run with
every go, ready and model step held high that the unchanged drain passes to step 62, and the task
with free timing passed step 48 (2,631 s of one core) before its wall limit of 3,000 s ended it. The
tests below were run in the copy with ``python3 scripts/run_tests.py NAME``, and on the unchanged
tree each of them passes but hfc_code_rate16, a known issue.

=============== ====== ==========================================================================
Test            Result Checks that failed, in order
=============== ====== ==========================================================================
hfc_basic       fail   comparison with the model (a byte), a_obj_stream, a_order, a_obj_end,
                       then the testbench's hang check
hfc_classes     fail   comparison with the model (a byte), a_obj_stream, a_order, hang check
hfc_limit       fail   comparison with the model (job), a_order and a_obj_stream, a_obj_end, hang
                       check
hfc_forms       fail   a_order and a_obj_stream, comparison with the model (job), a_obj_end, hang
                       check
hfc_archived    pass
hfc_framing     fail   comparison with the model (a byte), a_obj_stream, a_obj_end
hfc_abort       fail   comparison with the model (a byte), a_obj_stream, a_obj_end
hfc_migrate     fail   a_order and a_obj_stream, comparison with the model (job), a_obj_end, hang
                       check
hfc_behind      fail   comparison with the model (a byte), a_obj_stream, a_obj_end
hfc_pass        pass
hfc_rate        fail   comparison with the model (a byte), a_obj_stream, a_no_stall, hang check
hfc_reset       fail   comparison with the model (job), a_order and a_obj_stream, a_obj_end, hang
                       check
hfc_code_mix    pass
hfc_code_rate   pass
hfc_code_rate16 known  the same failure as on the unchanged tree
hfc_code_codes  pass
top_arc_get     fail   a_obj_stream, a_obj_end, a_obj_job of en_stripe_chk, a_order, a_no_stall,
                       then the cycle watchdog at 3,000,000 cycles
top_arc_migrate fail   a_obj_stream, a_mobj_job of en_stripe_chk, a_order, a_obj_end, a_no_stall,
                       then the cycle watchdog at 3,000,000 cycles
=============== ====== ==========================================================================

The assertions are those of en_hfc_chk unless named otherwise. a_obj_stream fires in each of the 12
tests that the copy fails, first or within three cycles of the testbench's first error. en_hfc codes
no block in hfc_archived, whose archive blocks arrive coded and leave unchanged and whose other
blocks are kept in their source form, nor in hfc_pass, whose objects have a format bit of 0.
tb_en_hfc_code holds the code side without the drain.

The en_get_plan proof is complete. Its wrapper resets the unit once and then drives every request
field and ``res_ready`` freely in every cycle, with k from 1 to 8, m up to 4, l up to m, supports
below k and E below k + m at each request. Because the inputs are free, the proof holds for every
erasure set, l and support of those sizes. At every result the wrapper checks the properties below
and compares the whole result with a reference plan that it computes row by row from the request
as taken. Invariants tie the unit's copy of the request, its state and step, and its rows, union
and count so far to the reference plan at each step of the fixed schedule, so k-induction closes
at depth 1. The count of shards left is compared as the unit forms it, a quarter of the erased
data shards in each local step, because that count can wrap below zero before the last quarter.

k is held to 8, because the same wrapper with k up to 16 took 50 s of one core against 15 s. The
erased data shards 8 to 15, which the unit counts in its last two local steps, and survivor bits 12
to 19 are therefore checked only in simulation. The cover task reaches an unrecoverable plan with
at most m erased data shards, a plan that uses both steps, two local rows that hold the same
single shard, a plain Reed-Solomon plan of k = 8 with four erased data shards, and a result held
for two cycles, all by step 13.

A chosen local row whose support holds exactly one erased data shard can only come from step 1.
Its shard is repaired by the row itself or by a lower local row, and step 2 takes only rows that
hold a shard left over. a_local_once and a_local_rule therefore read the rows of step 1 from the
result. The properties are checked at every result:

============== =================================================================================
Property       Requirement
============== =================================================================================
a_unrec_rule   ``res_unrecoverable`` is set exactly when the rows outside E and outside step 1
               that hold a leftover shard are fewer than the leftover shards
a_unrec_empty  an unrecoverable result has no row and no survivor
a_rows_count   a recoverable result has as many rows as erased data shards
a_rows_live    every chosen row is below m and its parity shard is outside E
a_local_once   no two chosen local rows hold the same single erased data shard
a_local_rule   in a recoverable result, the chosen local rows whose support holds exactly one
               erased data shard are the rows of step 1, each the lowest local row outside E
               whose support holds its shard as the only erased one
a_solve_useful every other chosen row holds a leftover shard
a_solve_order  no row that holds a leftover shard and is outside E, outside step 1 and not
               chosen comes before a chosen row of step 2 (global rows first, then local rows)
a_surv_support the survivor set is the chosen parity shards and the data shards outside E in
               the support of a chosen row
a_surv_lowest  with l = 0, every row's support holding all k data shards, and E holding a data
               shard and at most m shards, the survivor set is the k lowest-index shards
               outside E
a_reference    the result equals the reference plan
a_one_plan     ``plan_ready`` only while no plan is in flight
a_res_owned    ``res_valid`` only while a plan is in flight
a_bound        the result within 40 cycles of the request handshake
a_res_held     a result that is not taken stays valid and unchanged
============== =================================================================================

a_rows_count, a_local_rule, a_solve_useful and a_solve_order fix the rows of a recoverable result,
and a_surv_support its survivors, so a_reference adds a second statement of the same rule rather
than a new check. Each fault below was planted in a copy of en_get_plan.v outside the tree and run
once by hand. The bounded runs leave out the invariants, so that a property and not an invariant
reports the fault, and run from reset to depth 14. The run of the stuck done state was made to
depth 42 with a_bound alone, because the same run with every property did not end within 400 s.
"Alone" marks a run with that property only. The prove task fails on every copy, because its
induction fails.

=================================================== ============================================
Fault                                               Properties that fail, at step
=================================================== ============================================
step 2 goes on past the count of shards left        a_unrec_rule, a_reference (12)
an unrecoverable result keeps its rows              a_unrec_empty, a_surv_support, a_reference
                                                    (12)
unrecoverable only with two or more shards left     a_rows_count, a_unrec_rule, a_reference (12)
step 1 takes a local row whose parity shard is in E a_rows_live, a_local_rule, a_solve_useful,
                                                    a_reference (12)
step 1 takes a second row for a repaired shard      a_unrec_rule, a_reference (12), a_local_once
                                                    alone (12)
the highest local row is taken as a global row      a_local_rule, a_reference (12)
step 2 takes any row with a support                 a_solve_useful, a_unrec_rule, a_reference
                                                    (12)
step 2 in reverse row order                         a_solve_order, a_reference (12),
                                                    a_surv_lowest alone (12)
the survivor set keeps the erased data shards       a_surv_support, a_reference (12)
an unrecoverable plan stays in the done state       a_bound alone (41)
the result is dropped without ``res_ready``         a_one_plan, a_res_held (13)
``plan_ready`` while the result waits               a_one_plan (12)
reset into the result state                         a_res_owned (1)
=================================================== ============================================

Every copy also failed get_plan_stall, and every copy but the dropped result failed get_plan, whose
``res_ready`` is always high. In each failing run the concurrent assertion of the property above
fired in en_get_plan_chk, a_local_once and a_surv_lowest included.

The wall times below are those of one ``make formal`` run on 8 cores shared with simulations
(load average about 40), 6 minutes 18 seconds in all.

=========== ============================================================ ========== =========== ========
Proof       Property                                                     Engine     Depth       Time
=========== ============================================================ ========== =========== ========
en_merge    every block of every object is delivered once and in order,  smtbmc     13          205 s
            over two objects (8-byte words, three blocks)
en_tier     a free buffer is never owned by two jobs, a release gives    smtbmc     unbounded   136 s
            it to software, an abort returns all of its buffers, CONS    (k-ind.)   (induction
            trails the reads in flight (2 pools with a prefetch depth of            depths 6
            4 and windows of 8 handles, 2 sets of 9 slots, 4 jobs of 1              and 4)
            or 2 buffers, 2 refill commands and beats)
en_dma      each AXI ID returns its bursts to their owners in order,     smtbmc     unbounded   5 s
            and no tag is lost                                           (k-ind.)   (induction
                                                                                    depth 4)
en_rs       a parity bank is never written while it still owes parity    abc pdr    unbounded;  152 s;
            reads, for the encoder and the decoder role, and no role     and smtbmc bmc 29      359 s
            takes the other's bank while the other has a job in
            progress
en_host     a queue with DRAIN set has no job in flight 28 cycles later  abc bmc3   64          68 s
            (8 queues, 2 job slots, PUT and read-path requests answered
            after one cycle)
en_common   FIFO, arbiter, packer and realigner invariants               smtbmc     24          13 s
en_get_plan the repair plan of every request with k up to 8, one plan    smtbmc     unbounded   15 s
            at a time, the result within 40 cycles and held until taken  (k-ind.)   (induction
                                                                                    depth 1)
en_hfc      every byte of every block of two objects leaves once and in  abc bmc3   33, 22, 22, 571 s
            order, as itself or in the coded form of its whole block,    and abc    12;
            with first and last word, job, port and clen of its object,  pdr        unbounded
            a PUT behind a MIGRATE that never streams is never read, and
            a word is taken or leaves in bounded time (tasks coded,
            framing, abort, pass, silent, see below)
en_hfd      the same through en_hfd, in decoded or unchanged form, with  abc bmc3   25, 28, 33, 534 s
            ``bad`` and ``rej`` on the last word of a bad block only                23
            (tasks decode, fault, reject, pass)
=========== ============================================================ ========== =========== ========

The times of en_hfc and en_hfd are the CPU seconds of their tasks summed, from runs of their own
(``python3 scripts/run_formal.py --run en_hfc_coded`` and so on, one task per core) with plain bmc3,
and not from the run above. The time of en_get_plan is the CPU of its prove task on a core of its
own, and its cover task took 7 s more. The time of en_tier is the wall time of its prove task,
run beside its cover task (75 s) on the shared machine, and its cons task took 2 s. The engine
settings of coded, reject and the bounded en_rs run have changed since (see "Proof engines"). The
cover runs of en_dma, en_merge and en_rs pass in the ``make formal`` run above, and that of en_tier
passes beside its prove task. The concurrent assertions have the same name or content as the proof
properties:

=========== ===================================================== =================================
Proof       Properties of the wrapper                             Concurrent assertions
=========== ===================================================== =================================
en_tier     a_alloc_free, a_take_returned, a_move_returned,       en_tier_pool_chk: a_alloc_free,
            a_sw_absent, a_block_once, a_return_once, a_job_once, a_move_returned, a_refill_unowned,
            and in the task cons a_cons_p0, a_cons_p1,            a_block_count, a_ret_count,
            a_reads_p0, a_reads_p1                                a_jrel_all, and none for the
                                                                  task cons
en_rs       a_no_overwrite, a_dec_no_overwrite, a_no_extra_read,  en_rs_chk: the same names, and
            a_dec_no_extra_read, a_pair_room, a_dec_pair_room,    a_fill_apart, a_read_drain_bank,
            a_chk_room, a_no_borrow_busy, a_dec_no_borrow_busy,   a_dec_read_drain_bank for the bank
            bank exclusion                                        exclusion
en_dma      a_order, a_empty, a_count, a_push                     en_dma_tagq_chk: the same names
en_merge    a_obj_stream, a_bdat_order, a_obj_bytes, a_order      en_merge_chk: the same names
en_host     p_drain_bound                                         en_host_chk: a_drain_bound, whose
                                                                  bound follows the work in flight
en_common   count range, no overflow, one-hot grant, grant        en_fifo_chk, en_arb_rr_chk,
            requested, work conserving, full words                en_arb_wrr_chk, en_pack_chk,
                                                                  en_realign_chk
en_get_plan a_unrec_rule, a_unrec_empty, a_rows_count,            en_get_plan_chk: the same names
            a_rows_live, a_local_once, a_local_rule,
            a_solve_useful, a_solve_order, a_surv_support,
            a_surv_lowest, a_reference, a_one_plan, a_res_owned,
            a_bound, a_res_held
en_hfc      a_obj_order, a_obj_bytes, a_obj_end, a_obj_clen,      en_hfc_chk: a_order, a_sobj_bytes,
            a_obj_stream, a_plan_order, a_read_order,             a_smobj_bytes, a_obj_end, a_clen,
            a_mread_order, a_no_stall                             a_obj_stream, a_plan_count,
                                                                  a_no_stall
en_hfd      a_obj_order, a_obj_bytes, a_obj_end, a_obj_stream,    en_hfd_chk: a_out_bytes, a_obj_end,
            a_bad, a_no_stall                                     a_obj_stream, a_bad_rej,
                                                                  a_no_stall, and immediate errors
                                                                  for the user and for ``bad``
                                                                  outside the last word of a block
=========== ===================================================== =================================

The pairs were matched by name and content. Helper invariants of the en_tier wrapper that depend
on its environment (the job range, the allocation's pool, the NEED_MAX bound), the FIFO pointer
relation and the followed buffer stay in the wrapper only, as do the invariants of the en_get_plan
wrapper (``i_`` names), which tie the unit's registers to the reference plan.

Mutants
-------

``make mutants`` applies one-line faults to copies of the tree and runs each row against the tests
its row names, each row as a make job of its own, one test at a time in the order the row names
them, stopping at the first kill. A row may name first the test that killed it in an earlier run
(M04, M07, M13, M14, M17, M18, M23, M37, M39, M41 and M43 do), followed by the patterns that name
all the tests of its unit, so that the row costs one test while that test still kills it and runs
every test of its unit when it no longer does.
``scripts/mutants.py draw`` drew the lines once with shuf on a fixed seed, half of them from
control logic, and picked each fault from a fixed operator list. The table
``dv/mutants/table.tsv`` was committed before any run, and it lists these deliberate test bugs with
their old and new text and the tests that run against them. A row leaves the table only when it
does not build or its line is gone, and later draws only add rows. An edit above a row moves its
line, and the nearest line with the same text stands for it. No prep reads ``rtl/``, so the
tests of a row link their prep folders from ``build/prep/`` of the tree, which make fills before
the row starts, instead of preparing their cases again in the copy. A mutant is killed when one of
its tests fails through a check, an assertion or the cycle watchdog. A wall-clock time-out is no
kill, and a failed prep fails the row.
A survivor needs a new test or a proof of equivalence, and at most two may be waived, each with a
reason in ``dv/mutants/waivers.txt``. ``scripts/mutants.py prove`` runs eqy on the mutated module,
which matches registers by name. A mutant that only changes a value a register holds while nothing
reads it is proved with ``--register`` and ``--when`` instead. Both modules are flattened, their
flip-flops become inputs and outputs, and one cycle is checked with the same inputs and state in
both copies, except that the named register may differ where the condition does not hold. The
outputs and the next state must agree, the named register included wherever the condition holds in
the next cycle, so two copies that start in the same state never differ.

The table holds 48 rows, 24 in control logic and 24 in data logic: 26 of the first draw of 30, the
shares of en_lzd (M32 to M35), en_get (M38 to M41), en_hfc (M45 to M48) and en_hfd (M49 and M50)
drawn when their tests first passed, and replacements for rows whose lines are gone (M31 for M22,
M36 for M30, M37 for M12, M42 for M06, and M43 and M44 for M16 and M21, whose lines moved to
en_tier_pool_regs.v when en_tier_pool was split). The lines of M09 and M31 were moved with their
statements, because the nearest line of the same text had become another statement. The en_hfc
rows were drawn on seed 20261222, because the default seed and 20261221 both drew lines of
en_hfc_class.v, which was kept out of the draw while its timing was reworked. The en_hfd rows use
the default seed. Each of the six rows names only tests whose testbench holds the mutated module:
M45 the 15 tests of ``hfc_`` that are not known issues (en_hfc_build_code is in both en_hfc
testbenches), M46 to M48 the 12 tests of tb_en_hfc, M49 the tests of ``hfd_`` and ``get_arc_``,
and M50 the eight tests of tb_en_hfd and those of ``get_arc_``.

In the last run of M01 to M44 (the CI runs of that state, see "CI run time"), 34 were killed, two
are proved equivalent by eqy (``scripts/mutants.py prove``, recorded in
``dv/mutants/equivalent.txt``) and two are waived (M26 and M44). M01 is killed by ``a_reset_ready``
of the tag queue checker, which requires the queue to refuse a push while it is in reset.

M45 to M50 have not yet run in CI. Each was run once with ``scripts/mutants.py row``, at most two
rows at a time on the shared 8-core machine, with the results below. The time is that of the whole
row, its copy of the tree and testbench builds included.

=== ======================= ======= ============================================ ============== ====
Row Line                    Kind    Change                                       Killed by      Time
=== ======================= ======= ============================================ ============== ====
M45 en_hfc_build_code.v:336 control ``hold_valid`` set, not cleared, in S_LIMIT  hfc_code_mix   12 s
M46 en_hfc.v:595            control CRC advances on ``fill_valid || fill_ready`` hfc_basic      11 s
M47 en_hfc.v:455            data    ``!obj_end`` inverted in FRAME_HDR           hfc_archived   33 s
M48 en_hfc_drain.v:135      data    drain read address starts at all ones        hfc_basic      13 s
M49 en_hfd_table.v:72       control ``ld_ready`` outside ST_LOAD                 hfd_dec_random 4 s
M50 en_hfd_rebuild.v:447    data    ``rb_match15`` set, not cleared, on a start  survived       86 s
=== ======================= ======= ============================================ ============== ====

M45 and M49 hang their testbench, which the cycle watchdog of tb_en_hfc_code and the transfer
watchdog of tb_en_hfd_dec stop. M46 and M47 corrupt output bytes that the testbench compares with
the model, and M48 also fails ``en_hfc_drain_chk``. M50 survived all 13 of its tests.

M50 is equivalent to the design. ``rb_match15`` is read only in the literal and extension phases,
and every path from a start into those phases takes a token, which writes the flag again. eqy
proved 408 partitions of en_hfd_rebuild, failed on the partition of ``rb_match15`` and was stopped
at a limit of 20 minutes. The one-cycle check (``scripts/mutants.py prove M50 --register rb_match15
--when "rb_phase == 4'd2 || rb_phase == 4'd4 || rb_phase == 4'd5"``) passed with abc pdr in 17 s
of CPU, and the same check with the condition left out (``--when "1'b0"``) fails, as it must.

M51 to M54 were drawn for locally repairable codes with ``scripts/mutants.py draw --count 4
--since 66134db`` on the default seed, which takes only the lines of ``rtl/`` added or changed
since release 1.1, and the table was committed before any of them ran. The draw put all four in
en_get_ctl_fin.v, two in control logic and two in data logic by the script's rule. They name the
tests ``get_ctl_``, ``get_out_`` and ``get_plan``, and each was run once with
``scripts/mutants.py row`` on the shared machine:

=== ====================== ======= =========================================== ============= ====
Row Line                   Kind    Change                                      Killed by     Time
=== ====================== ======= =========================================== ============= ====
M51 en_get_ctl_fin.v:177   control a refused MIGRATE goes on to the decode     get_ctl_mix   15 s
                                   queues and an OK one ends
M52 en_get_ctl_fin.v:214   control the DMA_ERROR flag written outside the      get_ctl_mix   6 s
                                   evaluation cycle
M53 en_get_ctl_fin.v:166   data    a plan with too few rows leaves the early   get_ctl_lrc   51 s
                                   flag set
M54 en_get_ctl_fin.v:144   data    an early pass is never marked early         get_ctl_mix   16 s
=== ====================== ======= =========================================== ============= ====

Across the table that makes 43 killed, three proved equivalent and two waived.

Coverage
--------

``make coverage`` builds each testbench of its list once under Verilator with line and branch
coverage and with its assertions, runs the tests of ``dv/coverage.txt`` from that build with the
seed, random initial state and plusargs that ``make test`` gives them (these runs are the tests'
only runs, see "Running the tests"), merges the data and reports lines and branches per unit of
``rtl/``. It fails on a failing test, a test without
data, a line of the data that does not parse, below 90% of the lines or of the branches of the
shipped RTL in total or in any unit, and when a cover point of the test plan is never hit. The test
plan lists what is left out and why: the testbenches, checkers and RAM macro models, two functions that only compute
localparams at elaboration, and two checkers that Verilator cannot build.

The five throughput runs, top_perf, top_perf_raw, top_perf_get, top_latency_400 and
top_latency_1000, each a PUT or GET of 16 objects of 1 MiB, run in ``make test`` with their full
objects and conditions and are left out of the coverage run (``LEFT_OUT`` in
``scripts/coverage.py``, which the report names). The comparison that allows it was measured on the
data of one coverage run of all 202 tests (``make coverage JOBS=8`` before the change, 1,226 s wall
and 4,058 s of CPU on 8 shared cores): all tests but top_latency_1000, whose data a known failure
always left out, reached 3,802 of the 3,813 line and branch points of ``rtl/`` (1,398 of 1,405
lines, 2,404 of 2,408 branches) and all 18 cover points, and the other 197 tests alone reached the
same 3,802 points and the same 18 cover points, so every unit's figure and the total are the same
without the five. No point is reached by any of the five alone. The five took 1,024 s of the 2,944 s
of CPU of the coverage runs of that measurement. A test whose unit gains code that only it reaches
would show as a point missed in ``build/coverage/missed.txt``, and then belongs back in the run.

The four archive throughput runs (top_perf_arc, top_perf_arc_get, top_perf_arc_migrate_in and
top_perf_arc_migrate_out) are left out the same way. The CI run of the archive format (``.ci/run``
on 8 CPUs, 248 tests under coverage with these four included, 247 of them with data and
hfc_code_rate16 a known failure) reached 4,938 of the 4,970 points
(1,786 of 1,800 lines, 3,152 of 3,170 branches) and all 44 cover points. The report of the same
data without the four (``scripts/coverage.py --report`` with them in ``LEFT_OUT``) gave the same
figure for every unit, the same 32 points never reached and the same 44 cover points hit. The four
took 1,305 s of the 4,758 s of the coverage runs of that CI run (top_perf_arc_get 571 s,
top_perf_arc 446 s).

The two throughput runs of locally repairable codes (top_perf_lrc and top_perf_lrc_get) are left out
the same way. A complete coverage run of the state of locally repairable codes (``make coverage
COVERAGE_ALL=1 JOBS=5`` on the shared machine, 268 tests with data and hfc_code_rate16 a known
failure, these two included) reached 5,028 of the 5,061 points (1,816 of 1,831 lines, 3,212 of
3,230 branches) and all 63 cover points, and the report of the same data without the two gave the
same figure for every unit, the same 33 points never reached and the same 63 cover points hit.

The coverage run holds only the tests of ``dv/coverage.txt``, 58 of the 266 tests that the lists
above leave in, on 22 of the 34 testbenches. ``scripts/coverage.py --choose`` wrote that list from
the per-test data of that complete run by a greedy set cover: the next test is the one that reaches
new line, branch or cover points at the least cost per point, its cost being its run's seconds and,
for a testbench not yet built, that build's seconds, and a test that the others make redundant is
then dropped. The report over all 266 tests and the report of the same data over the 58
(``scripts/coverage.py --report --all`` and ``--report``) both give 1,816 of 1,831 lines and 3,212
of 3,230 branches, the same figure for every unit, the same 33 points never reached and all 63
cover points hit. The 58 runs took 606 s of the 4,048 s of the coverage runs of that run and their
22 builds 738 s of the 814 s of builds (wall seconds of each job on the loaded machine). Every test
left out still runs in ``make test``. A change of the RTL or of the tests can reach a point that
only a test outside the list reaches, so after one the complete run and ``--choose`` are run again
and the new list is committed.

The 63 cover points are the 19 of the test plan's table in tb_top, the six of the repair plan in
each of the three instances of its checker that the list runs (in tb_top and in the testbenches of
en_get_ctl and en_get_plan), the archive points of the unit testbenches and the other checkers' cover statements,
and every one was hit. The unit figures below are those of that report.

========== ================ ================ ==============
Unit       Lines            Branches         Target name
========== ================ ================ ==============
common     69/69 (100%)     138/138 (100%)   make coverage
en_dma     86/86 (100%)     206/206 (100%)   make coverage
en_get     214/221 (96.8%)  581/582 (99.8%)  make coverage
en_hfc     228/233 (97.9%)  429/438 (97.9%)  make coverage
en_hfd     165/167 (98.8%)  333/338 (98.5%)  make coverage
en_host    163/163 (100%)   253/254 (99.6%)  make coverage
en_lzc     238/238 (100%)   313/314 (99.7%)  make coverage
en_lzd     137/137 (100%)   316/316 (100%)   make coverage
en_merge   13/13 (100%)     52/52 (100%)     make coverage
en_rs      340/341 (99.7%)  235/236 (99.6%)  make coverage
en_split   12/12 (100%)     46/46 (100%)     make coverage
en_stripe  48/48 (100%)     106/106 (100%)   make coverage
en_tier    103/103 (100%)   204/204 (100%)   make coverage
total      1,816/1,831      3,212/3,230      make coverage
           (99.2%)          (99.4%)
========== ================ ================ ==============

Verilator counts a block of statements as one line point and each arm of an if or case statement
as one branch point, so the totals are far below the line count of the sources. No unit is under
90%. Of the 33 points never reached, the 12 below lie outside the archive coders and each has its
reason. The 21 others lie in en_hfc (14) and en_hfd (7), and ``build/coverage/missed.txt`` lists
them. They have not been analysed yet. None of the 33 is left out of the figures.

=================================== ============================================================
Point                               Reason it is not reached
=================================== ============================================================
en_get_ctl_fin.v:183, else arm      both decode queues hold two entries and there are two slots
                                    with at most one entry each, so a queue is never full
en_get_ctl_pha.v:225,               default arms of state machines that use all eight codes
en_get_ctl_phb.v:219,
en_get_ctl_ver.v:159
en_get_ctl_fin.v:187,               default arms of state registers that are reset and loaded
en_get_ctl_rec.v:161,               only with named states
en_get_ctl_phb.v:442,
en_get_plan.v:112
en_host_regs.v:272, false arm       with 64 queues a six-bit queue field is always below QUEUES
en_lzc_parse.v:613, saturation      a 64 KiB block has at most 65,794 bytes of LZ4, far below the
                                    saturation point of the 18-bit size estimate
en_rs.v:568, empty take             the decoder's drain takes only banks of rebuild stripes, which
                                    hold 1 to 4 rows, and check stripes free their bank without a
                                    drain
en_rs_ginv.v:266, default arm       the case lists all 256 input values
=================================== ============================================================

Coverage builds
~~~~~~~~~~~~~~~

Each testbench is verilated with ``--output-split-cfuncs 3000``. Its model files are compiled at
``-O1`` with two bounds on gcc's alias walking (``--param=sccvn-max-alias-queries-per-access=100``
and ``--param=dse-max-alias-queries-per-store=32``), and its cold files at ``-O0``. A testbench
whose coverage runs are short next to its build has its whole model compiled at ``-O0``, and a file
that holds a function of over 40,000 lines is compiled like the cold files. Verilator does not split
the coroutine of an initial block, so this rule still applies to tb_en_host, whose initial block is
one function of 144,297 lines. It compiles no file of tb_top cold. Before the split, the only
functions of tb_top over 40,000 lines were two of the three that register the coverage points, which
lie in cold files, and after it no function exceeds 12,000 lines.

The model's hot objects are linked ahead of its archive. Otherwise the linker meets the cold objects
first and keeps their ``-O0`` copies of the inline functions of Verilator's headers. One of them
reads the forced ``u_dut.rst_sync_n``, which every flop with a reset reads, and these copies took
about 5% of a tb_top run. Verilator's run-time library is compiled once at ``-O1`` by the first
testbench that needs it and linked into the others. Before, make compiled it again in every later
testbench, because the linked objects were older than the testbench's makefile, which cost about 8 s
of CPU per testbench at ``-O0``.

A profile of top_rs42_u4k (``perf record``) put 88% of a tb_top run in the generated evaluation
code, spread over about 60 functions with none above 3%, 5% in the forced reads above, 2% in the
run-time library's assertion control check, and the rest in start-up (6,821 coverage points are
registered) and the scheduler. ``-O2`` made the run no faster, which points to the size of the code
evaluated in every cycle (about 6 MB of machine code in the hot objects) rather than its quality. In
the compile, gcc spent 44% of its ``-O1`` time on the largest hot file walking aliases and 12% in
dead store elimination, and the bounds remove most of that. The same file took four times as long at
``-O2``, almost half of it in SLP vectorization.

The variants below were measured on the machine shared with other work, one CPU per process and
about three processes at a time. Build is the CPU of Verilator and of every compile of tb_top's
model, without the shared run-time library (about 13 s once), for ``scripts/coverage.py --verilate
tb_top dv/tb/tb_top.f`` and ``make -C build/coverage/obj/tb_top -f cover.mk``, the two steps of the
``cov-build/tb_top`` job of ``make coverage``. Runs are the CPU of the model on the case that the
test's prep writes, with the plusargs of ``scripts/run_tests.py --knobs`` and the seed of the test.
top_reset_mid is the mean of two runs. Each top_perf figure has in parentheses the previous build's
run of the same batch, because the shared machine moved the figures of one build by up to 10%
between batches.

======================================== ========== ======= ============== ================
Variant                                  Verilator  gcc     top_reset_mid  top_perf
======================================== ========== ======= ============== ================
previous build                           45 s       334 s   28.1 s         -
``-O1`` with the alias bounds            45 s       260 s   28.5 s         258 s (256 s)
``-O2 -fno-tree-slp-vectorize``, bounds  45 s       1,251 s 29.9 s         255 s (241 s)
split at 3,000                           47 s       294 s   29.4 s         -
split at 3,000 with the bounds           47 s       238 s   28.8 s         256 s (256 s)
split at 1,000                           47 s       220 s   29.6 s         -
split at 1,000 with the bounds           47 s       213 s   30.5 s         -
split at 3,000, bounds, hot objects      48 s       218 s   27.4 s         229 s (237 s),
first (kept)                                                               232 s (241 s)
kept, run-time library at ``-O2``        48 s       218 s   27.5 s         -
kept, without coverage (for comparison)  43 s       140 s   17.0 s         135 s (237 s)
======================================== ========== ======= ============== ================

The previous build took 386 s of gcc in a first, more loaded measurement. The run-time library took
16 s to compile at ``-O2`` instead of 13 s, for no measurable gain. The kept settings cut tb_top's
build from about 380 s to 266 s of CPU and its runs by about 3%. The run of top_perf takes about 3.2
times the 72 s of the simulator, against 3.3 to 3.6 times before. Runs of top_reset_mid under the
previous and the kept build wrote the same log and byte-identical coverage data after
``verilator_coverage --write`` (6,821 points, of which ``scripts/coverage.py``'s ``read_points``
gives 4,994 line and branch points of ``rtl/`` with 3,187 hit and 19 cover points with 4 hit), and
so did the runs of top_perf, hfc_abort (tb_en_hfc) and en_split_slowlist (tb_en_split). tb_en_hfc,
compiled at ``-O0``, took 54 s of compile CPU instead of 68 s. The other unit testbenches were not
measured, and neither was ``make coverage`` as a whole.

Synthesis
---------

``make synth`` synthesizes en_top for the slow corner of ASAP7 (RVT cells, SS libraries) against
``syn/constraints.sdc``, which sets the 2,083 ps clock with 50 ps of uncertainty and leaves 60% of
the cycle to the block at every port. The memory macros enter as library cells. The units below
are kept as modules of their own so that the cell report splits by unit, and logic is not
optimized across their ports. The clock figure is the synthesis estimate of the layout (wires,
clock tree and port buffers). Synthesis spends the spare time of every path on smaller cells, so
its slack stays near zero however short a path is, and the layout of each unit is the measure of
its timing.

========== ========= ========= ========= ====== ============
Unit       Instances Cells     Registers Macros Target name
========== ========= ========= ========= ====== ============
en_host    1         85,601    19,983    4      make synth
en_dma     1         147,040   38,199    70     make synth
en_tier    1         44,821    10,266    59     make synth
en_split   1         23,547    6,388     0      make synth
en_lzc     4         593,620   123,072   224    make synth
en_merge   1         7,425     1,375     0      make synth
en_hfc     1         756,670   118,455   32     make synth
en_stripe  1         33,792    7,450     8      make synth
en_rs      1         127,193   20,101    16     make synth
en_get     1         119,524   25,934    24     make synth
en_hfd     1         135,050   27,495    16     make synth
en_lzd     2         222,874   27,530    16     make synth
en_top     1         102       2         0      make synth
========== ========= ========= ========= ====== ============

The en_lzc and en_lzd rows count all their engines, en_get's row leaves out en_hfd, which sits in
it, and the en_top row holds the reset synchronizer and the glue between units. In all, en_top has
2,297,259 cells, 426,250 registers and 469 macros, and the estimate misses the clock by 31 ps
(1.5%). The latest path runs in the classifier of en_hfc's encoder, from ``slot_cur`` to
``lit_len``, a unit that did not change, and the layout of en_hfc meets setup with 93.9 ps to spare
at WC. This is the run of the current RTL, after the changes to en_host's SQ fetch and en_tier's
pool windows, made with ``make synth JOBS=2`` in 244 s of wall time and 419 s of CPU with a peak of
4,087 MB beside other work, and its netlist is the one that ``make gate`` ran below. The run of
release 1.2 before those changes missed by 67 ps (3.2%) in the parser of the fourth en_lzc, from
``parse_cmp_s8`` to ``parse_start``, and a run of that design with VERSION 1.1 by 128 ps on the
same path, so the estimate of the whole moves by tens of picoseconds with a change far from its
latest path.

en_host and en_tier, synthesized alone after their changes, give 87,449 cells with 20,577
registers and 45,780 cells with 10,263 registers. en_host meets the clock by 15 ps, on the path
from ``u_fetch.alloc_index`` to the command FIFO of the fetch. en_tier misses it by 17 ps, on the
path from ``clk_inc`` to ``clk_carry`` of the clock, which did not change and met it by 18 ps
before. Both layouts meet the clock at both corners, en_tier with 96.7 ps of setup slack at WC.

The state before locally repairable codes, synthesized again beside it, gave its earlier figures:
2,277,191 cells, 422,120 registers and a miss of 42 ps (2.0%) in the parser of the first en_lzd,
from ``pr_rem_base`` to ``pr_win``. The larger miss therefore comes with the changes of en_get,
en_rs, en_tier, en_hfc, en_stripe and en_top, although its path lies in en_lzc. The log gives only
the latest path of the whole, so each changed unit was also synthesized alone (``make synth
TOP=UNIT TOP_F=rtl/UNIT.f``), beside the same unit of the state before. Every one of them meets
the clock by its estimate, and none has less slack than before:

========== =========== ================================================ ===========
Unit       Slack (ps)  Latest path                                      Before (ps)
========== =========== ================================================ ===========
en_hfc     77          ``u_enc.u_class.slot_cur`` to ``lit_len``        70
en_rs      52          ``u_dec.coef_s3`` to ``u_dec.prod_s4``           51
en_get     48          ``u_ctl.u_phb.walk_addr`` to port                61
                       ``phb_cmd_addr``
en_tier    18          ``clk_inc`` to ``clk_carry``                     15
en_stripe  5           ``u_wr1.add_valid_s0`` to the write data of a    0
                       macro of ``u_wr1.u_data_fifo``
========== =========== ================================================ ===========

en_get is synthesized with en_hfd kept inside it, and its figure before is that of the state
before the repair plan was integrated (en_get document, "Repair plan").

The state before VERSION 1.1, with VERSION at 0x00010000, gave 2,272,792 cells and 422,112
registers and missed the clock by 50 ps in the classifier of en_hfc's encoder (en_hfc_class at 16
lanes), from ``slot_cur`` to ``lit_len``. A run of that state with ``JOBS=2`` beside the state of
42 ps gave the same figures again, so that difference came from the constant, which only en_host's register block
reads. Every unit but en_lzc and en_lzd still came out with another cell count (en_hfc 758,583
instead of 757,037, en_hfd 135,751 instead of 134,014), and en_dma with 8 more registers. The
state before ARC_BUSY had missed by 89 ps in the fourth en_lzc's parser, from ``parse_cmp_s8`` to
``parse_start``. The estimate of the whole therefore moves by tens of picoseconds with edits
elsewhere in the block, and its latest path moves between units that did not change.

Synthesized alone, en_hfc holds 760,109 cells, 118,263 of them registers, of which the 12 stream
histograms of its fill side take about 44,000 (760,898 before locally repairable codes). en_hfd
(``make synth TOP=en_hfd TOP_F=rtl/en_hfd.f``, not run again because its RTL did not change) met
the clock with 41 ps on a path from the rebuild's sequence rotation to the credit of a literal
decoder.

Before the archive coders, en_top had 1,375,673 cells, 275,662 registers and 381 macros, and the
estimate missed the clock by 68 ps in the fourth en_lzc's parser, from ``parse_eq_cur`` to
``parse_start``. Two rounds of cuts took that miss from 84 ps to 54 ps and then to 34 ps, when the
ports were still timed against a virtual clock, and a change that only removed an adder from the
parser's path gave 68 ps and was not kept. With the ports timed against a register's clock, as the
layout does, the same design gave 68 ps, and synthesis with the goal of speed 57 ps (a path in
en_lzc's output stage), which was not kept either. The layout of one en_lzc meets setup with
112.8 ps to spare at WC.

en_host keeps in flops only what its arbiter, enable, drain and completion logic read for every
queue in every cycle, and holds the rest of the queue configuration in a context RAM:

=========================================== ====== ===== ==========================================
Storage                                     Bits   Kind  Reason
=========================================== ====== ===== ==========================================
SQ and CQ bases, MSI address and data,      15,040 RAM   read one queue at a time (fetch commit,
coalescing time                                          CQ and MSI writer, register access)
SIZE, ENABLE, DRAIN, WEIGHT, SQ tail, CQ    2,944  flops read for every queue in every cycle
head, coalescing count                                   (eligibility, arbiter, CQ room, MSI)
fetch pointer, SQ head, CQ tail, phase      2,368  flops compared for every queue in every cycle
unissued and in-flight counts, room,        3,584  flops several queues updated in one cycle,
coalescing count, deadline                               deadlines compared in every cycle
ring error and lost index                   1,088  flops written by the error logic while the
                                                         register path owns the RAM write port
job table, 16 slots                         3,632  flops up to six writers per cycle, every slot
                                                         compared in every cycle
entry store, 16 slots                       4,288  flops read at two ports, by the heads of the
                                                         two admission queues
FIFOs                                       756    flops en_fifo, under the wrapper's threshold
=========================================== ====== ===== ==========================================

en_dma's storage:

=========================================== ============== ============== ===========================
Storage                                     Bits           Kind           Reason
=========================================== ============== ============== ===========================
read buffer                                 64 x 16 x 512  RAM (8 macros) read one beat at a time
write staging                               3 x 32 x 512   RAM            read one beat at a time
list walker store, two ports                2 x 64 x 386   RAM            read one beat at a time
beat error flags                            1,024          RAM wrapper    read one entry at a time
                                                           (flops)
read residue                                12 x 512       RAM            read one client at a time,
                                                                          with a 512-bit bypass
drain queues                                3,640          flops          every queue head is read
                                                                          in every cycle
read and write tag tables                   1,600 and 896  flops          the head is read in the
                                                                          cycle its response arrives
per-client output and skid registers        8 x 1,024      flops          port registers
W output queue                              4 x 577        flops          its head drives the W
                                                                          channel in every cycle
read command slices                         8 x 2 x 94     flops          input slices
=========================================== ============== ============== ===========================

RAM read data
~~~~~~~~~~~~~

A macro's read data is defined only in the cycle after the read, and the macro models return X in
every other cycle, so a stale read carries X into the design. A RAM wrapper keeps a register copy
of the read word (``HOLD`` = 1) only where the consumer can stall after the read cycle. Note that a
stale en_lzc position table entry only loses a match candidate and leaves a valid block, so the
en_lzc tests would not show a missing copy there.

============================== ==== ============================================================
Instance                       HOLD Consumer of the read data
============================== ==== ============================================================
en_dma_rd_buf ``u_ram``        0    output stage, in the cycle after the read
en_dma_wr ``u_stage``          0    W output FIFO, which has room reserved for every read
en_tier_pool ``u_store``,      0    registered in the cycle after the read
``u_return``
en_tier_adm ``u_policy_lo``,   1    policy register reads, which fail in simulation without the
``u_policy_hi``                      copy
en_lzc_hist ``u_ram``          0    window reads keep a copy of their own, and literal and raw
                                    copy reads enter a FIFO in the next cycle
en_lzc_out ``u_ram``           0    word FIFO, which has room reserved for every read
en_lzc_table ``u_bank``        1    s3, where a stall can hold the looked-up entry
en_lzd_hist ``u_ram``          0    registered in the cycle after the read
en_get_out_buf                 0    stored in the row register the cycle after the read
en_rs parity banks             1    the odd word of a pair can arrive cycles after the even
                                    word's read, and every en_rs test fails without the copy
============================== ==== ============================================================

CI run time
-----------

CI (``.ci/run``) must finish within 2 hours on a machine that may have only two cores. It runs the
test command as one make, with as many jobs as the CPUs that the run may use: ``JOBS`` defaults to
``nproc``, which reads the affinity mask, and no script keeps a job pool of its own. Every test of
``make test``, every coverage build and run, every proof task and every mutant row is a make job,
and each list writes its rules into ``build/mk/`` (``scripts/run_tests.py --make``,
``scripts/coverage.py --make``, ``scripts/run_formal.py --make``, ``scripts/mutants.py make``), so
a new ``tests.txt``, test line, testbench, proof or row is picked up without a change to the
Makefile. A job writes its result (``build/test/NAME/result``, ``build/coverage/run/NAME/result``,
``build/formal/NAME.result``, ``build/mutants/ID.result``) and exits 0, so that one failure stops
nothing, and each target's report reads the results once every job has ended and fails as before:
``make test`` on a test without ``TEST PASSED`` or with a failed prep, simulation or post check
(a ``known=`` test is run and reported without failing), ``make coverage`` on a failed or missing
run under Verilator, an unparsed line, a missed cover point or a figure under 90%, ``make formal``
on a proof that is not PASS, ``make mutants`` on a survivor that is neither proved nor waived.

The jobs of test, coverage, formal and mutants start longest first across all four, by the
expected seconds of ``scripts/seconds.txt``, a committed table measured in one CI run (a job that
is not in it, such as a new test, starts first). A test that runs under Verilator is one job,
``cov-run/NAME``, which ``make test`` and ``make coverage`` both wait for, so it is simulated once.
The setup comes first: the prep of every case, the simulator build of each testbench that keeps
tests there (a run without plusargs, which leaves the image in the simulator's cache) and the
coverage build of each testbench with a test under Verilator (verilated and compiled in one job,
keyed by its build and its longest run, so that tb_top's, the longest chain of the run, starts at
once). No run starts
before the setup has ended, because make starts a job whose prerequisites are not ready only after
it has started every other job it can: in an earlier two-core run, where the runs waited on their
own prep only, the throughput runs started after 40 minutes. The proofs need no setup, and a mutant
row needs only the preps of its tests, so they fill the CPUs meanwhile where the setup leaves some
free. Tests whose prep commands are the same share one prep folder (``build/prep/``), which
``make test``, ``make coverage`` and the mutant rows all link into each run folder. The
run-time library of Verilator is compiled once, by the first testbench that needs it, for all of
them. Each simulation in the simulator runs on one thread (``tools/sim``), because the simulator
otherwise starts a thread for every CPU of its mask in every job. ``make -n`` prints the coverage
builds without running them, and each make writes its rule files under a name of its own before it
renames them, so that two makes started in one tree do not mix them.

Where the CPU goes
~~~~~~~~~~~~~~~~~~

On two CPUs the wall time is the CPU time of all jobs over two, so the parts are given as the sum
of their jobs' seconds (the wall seconds of each job, every one of which had a CPU of its own, and
for a coverage build the time from its verilation to the end of its compile). The columns are the
two-core runs below of 20d91ab, the state before, and of 462c652, with each test simulated once,
each ``taskset -c 0,1 bash .ci/run`` on a clean clone with an empty HOME on the same 8-core
machine:

============================== ===== ======= ===== ======= ============================================
Part                           Jobs  20d91ab Jobs  462c652 Largest in 462c652
============================== ===== ======= ===== ======= ============================================
Top-level runs in the          77    2,978   40    2,220   top_perf_arc 198 s, top_perf_get 138 s,
simulator                                                  top_perf_arc_get 129 s
Unit runs in the simulator     175   152     135   105     lzc_rate 9 s, hfc_basic 5 s
Runs under Verilator, coverage 56    593     56    571     top_arc_stripe_edges 82 s, top_arc_migrate
list                                                       81 s, en_stripe_stall 74 s
Runs under Verilator, marked   -     -       24    235     top_msi 20 s, top_wrr 18 s
Coverage builds                20    1,037   20    986     tb_top 374 s, tb_en_hfc 81 s
Proof tasks                    20    1,031   20    1,004   en_hfd_reject 192 s, en_hfc_coded 150 s,
                                                           en_rs_bmc 125 s
Mutant rows                    44    265     44    250     M27 31 s, M26 29 s, M50 27 s
The rest                       -     642     -     551     preps, lint, elaboration, the model's
                                                           self-test, the simulator builds and the
                                                           reports
Total (CPU of the run)         -     6,698   -     5,922
============================== ===== ======= ===== ======= ============================================

The top_latency_1000 run, a known failure, has no seconds in its result and is counted in the rest.
The state of 462c652 simulates each test once, moves 24 short top-level tests to Verilator and
holds the model's shorter start-up (see "Running the tests" and below), and saved 776 s of CPU
(12%) on the state before: 805 s of simulator runs and 145 s of preps, against 213 s more under
Verilator. The same machine ran the largest top-level tests at different speeds in the two runs
(top_perf_arc 150 s and 198 s), so a part can move by a tenth between runs for no change of its
own.

After 462c652, the coverage builds split long functions, bound gcc's alias search and reuse
Verilator's run-time library (see "Coverage builds"), which cut tb_top's build from about 380 s to
266 s of CPU and its runs by about 3% on one core. The two-core run of 59f40d0 below holds that
change and VERSION 1.1, and its 20 coverage builds took 672 s instead of 986 s (tb_top 265 s). It
failed top_reset_mid, top_get_reset, top_arc_reset and top_random_reset, whose check of the
registers after a reset in mid-test still expected VERSION 1.0, so those four ended early and its
total of 5,487 s is short by their remaining seconds. d9d242b takes VERSION from one constant in
tb_top and one in the model, and its runs below passed.

The model's start-up was measured apart from CI. Each of the 176 distinct prep commands was run
once before and once after the change, three at a time under ``taskset -c 2-7`` on the shared
machine by a loop over ``prep_folders()`` of ``scripts/run_tests.py`` (no make target runs the
preps alone), and the user and system seconds of each process summed to 458 s before and 313 s
after (top_perf_arc_get 18 s and 17 s, top_stripe_edges 16 s and 10 s), with every output file
byte-identical. The model now imports galois only where a case needs a field, reads the product
table of galois from a cache under ``build/`` (see ``dv/model/README.rst``), compresses a repeated
block once and keeps a pad at the top of its heap. The unit generators that call galois directly
(en_stripe, en_rs and the GF vectors, 18 preps) make its prime field plain Python as the model
does, and still pay the numba compilation of GF(2^8), about 57 s of CPU in all.

The simulator's cache speeds a second run of the same test far more than a run of another test:
on one CPU top_rs83_u16k took 36, 24 and 10 s in three runs one after another, but 29 and 29 s
with top_gate_arc run between them, and top_sizes took 76 s from an empty cache and 79 s after
four short runs. A warm-up of the cache before the tests was therefore not added.

Proof engines
~~~~~~~~~~~~~

Three proof tasks run with engine settings that reach the same depth with less CPU. Their
properties, cases, assumptions and depths are those of before, and every other task is unchanged.

============= =================== ========================================== ===== ============ ===========
Task          Engine before       Engine now                                 Depth CPU before   CPU now (s)
                                                                                   (s)
============= =================== ========================================== ===== ============ ===========
en_hfc_coded  ``abc bmc3``        ``abc &get; &scorr; &synch2; &put; bmc3``  33    141.8, 141.5 73.6, 68.0
en_hfd_reject ``abc bmc3``        ``abc &get; &scorr; &synch2; &put; bmc3``  33    168.4, 183.7 128.8, 131.2
en_rs_bmc     ``smtbmc bitwuzla`` ``smtbmc bitwuzla -rwl 1``                 29    129.6, 131.6 98.8, 100.7
============= =================== ========================================== ===== ============ ===========

In coded and reject, ABC merges the signals that ``&scorr`` proves equal in every reachable state
and rewrites the logic with ``&synch2`` before bmc3 unrolls it. Both steps keep the value of every
assertion output in every run from the initial state, so bmc3 checks the same 33 frames of a
smaller model. In en_rs_bmc, bitwuzla runs at rewrite level 1 instead of its default of 2. The CPU
falls by half in coded and by about a quarter in reject and en_rs_bmc.

Each figure is the CPU time (user and system) of one ``python3 scripts/run_formal.py --run NAME``
under ``taskset`` on a CPU of its own of the 8-core machine shared with other work. Each run of
the new setting ran at the same time as the run of the old one beside it, which ran from a copy of
the previous commit. All 20 tasks passed with the new settings. In ``scripts/seconds.txt`` the
three tasks hold their figures of the two-core CI run scaled by the ratio of the mean figures. No CI
run has been made with the new settings.

The planted faults were run again against the new settings from copies of the tree. The drain
that takes a block ticket without its command fails a_obj_clen of coded at step 10, and ``last``
on every replayed block fails a_obj_end of reject at step 20, both as with plain bmc3. No fault of
en_rs_bmc was recorded, so a copy whose decoder admits a check stripe without room in the
check-result buffer (``chk_room`` tied to 1 in en_rs.v) was run, and it fails a_chk_room at step 22
under both settings.

These were tried and not kept, because they saved less than a fifth of a task's CPU or cost more:

- reject: the Glucose, CaDiCaL and Satoko solvers of bmc3 (the same or up to 60% slower),
  ``dc2`` alone, ``&scorr`` with ``dc2``, LUT mapping with ``&if`` and ``&mfs`` (up to 15% less),
  smtbmc with yices (60% slower) or bitwuzla and btormc (stopped at steps 25 and 26 after 5 and
  15 minutes), and one run of bmc3 per assertion (256 s summed, against about 180 s for all of
  them in one run).
- en_rs_bmc: abc bmc3 (each step from 20 on took about twice the one before, stopped at step
  23), smtbmc with yices or boolector and btormc (all slower), ``--nomem``, ``--stbv``, a
  flattened model with ``opt -full`` (about 10% less) and other bitwuzla options.
- en_merge_bmc: abc bmc3 with and without ``dc2``, smtbmc with yices and btormc, ``--stbv``,
  ``--nounroll``, ``--nomem``, other bitwuzla rewrite levels and options, and ``memory_map`` of
  every memory (12% less in a paired run).
- en_rs_cover: smtbmc with yices or boolector, btormc, ``--nomem`` and bitwuzla options.
  ``opt -full`` before the flow's own preparation saved about a quarter, but only because it
  resolves undefined multiplexer inputs in en_rs_cache and en_rs_dec to one value, where the flow
  otherwise makes them free inputs. With those made free first it saved nothing, so it was not
  kept.
- The other bounded tasks of en_hfc and en_hfd: ``dc2`` or the resynthesis of coded save up to
  38% of their bmc3 time (the pass task of en_hfc gets slower), but that time is 35 s or less
  beside about 20 s of model building, so a whole task gained a fifth at most (fault) and mostly
  far less. Lighter synthesis scripts (``opt -fast`` for ``opt -full``, no opt pass after
  ``techmap``) made the model building slower.
- en_tier_prove and en_tier_cover at bitwuzla rewrite level 1, and ``dc2`` before PDR in en_rs:
  slower.

Measured runs
~~~~~~~~~~~~~

Each on a clean clone with an empty HOME, on an 8-core machine shared with other work (helpers'
layouts, proofs and simulations on the CPUs that the run did not use), so every wall time is an
upper bound for a machine of its own:

========================================= ======= ============= ========== ===========================
Command                                   Commit  Wall          CPU        Result
========================================= ======= ============= ========== ===========================
``taskset -c 0,1 bash .ci/run`` (2 CPUs)  20d91ab 56 min 40 s   6,698 s    passed, release 1.0 state
``taskset -c 0,1 bash .ci/run`` (2 CPUs)  462c652 49 min 44 s   5,922 s    passed
``taskset -c 6,7 bash .ci/run`` (2 CPUs)  59f40d0 46 min 0 s    5,487 s    failed 4 tests (VERSION)
``taskset -c 0,1 bash .ci/run`` (2 CPUs)  d9d242b 47 min 9 s    5,603 s    passed, release 1.1
``taskset -c 2-7 bash .ci/run`` (6 CPUs)  d9d242b 21 min 38 s   6,253 s    passed, release 1.1
``taskset -c 0,1 bash .ci/run`` (2 CPUs)  db25945 55 min 8 s    -          passed, release 1.2
``taskset -c 2-7 bash .ci/run`` (6 CPUs)  db25945 21 min 37 s   -          passed, release 1.2
``taskset -c 0,1 bash .ci/run`` (2 CPUs)  d9b4a01 60 min 33 s   -          passed, mends at the ports
``taskset -c 2-7 bash .ci/run`` (6 CPUs)  d9b4a01 23 min 13 s   -          passed, mends at the ports
``taskset -c 0-5 .ci/run`` (6 CPUs)       983de2b 21 min 41 s   -          passed, document change
========================================= ======= ============= ========== ===========================

The two runs of d9d242b ran at the same time, on CPUs 0 and 1 and on CPUs 2 to 7, and so did the
two runs of db25945, the code of release 1.2, which started 27 minutes apart. The CPU time of the
two runs of db25945 was not recorded as a whole. The jobs' own seconds of the two-core run (the
wall seconds of each job, each on a CPU of its own) were 2,966 s for the 56 top-level runs in the
simulator (538 s of them the 11 tests of locally repairable codes), 138 s for the 138 unit runs in
the simulator, 842 s for the 81 runs under Verilator and 920 s for the 22 proof and cover runs. The
engine settings of three proof tasks saved about 80 s of that against the 1,004 s of 462c652, while
the proof of the repair plan added 22 s.

The two runs of d9b4a01 started together, on CPUs 0 and 1 and on CPUs 2 to 7. Its test and coverage
runs summed to 4,240 s and its 23 proof and cover runs to 1,146 s of job time on the two-core run.
That run took 5 minutes 25 seconds more than the one of db25945, for the six new top-level tests
and four new unit cases, for the en_tier proof over the larger windows and its new task, and for
the check of the RING_ERROR latency that tb_top then made in every cycle of every top-level test.
The savings of the model, the generators and the mutant rows (about 1 to 1.5 minutes) are inside
that figure. The check now samples the read buffer only while an SQ beat is on its way, which
took top_perf from 114 s to 97 s with its compile on one CPU, after both runs.

The two-core run of release 1.2 took 8 minutes more than that of release 1.1, mostly for the tests
of locally repairable codes, and it is within the aim of 75 minutes on this machine. An earlier
machine ran 56c67aa, a state of the same tests, RTL and proofs as 20d91ab, in 104 minutes 21
seconds with 12,437 s of CPU, 1.86 times the CPU of 20d91ab here. At that ratio release 1.2 would
take about 102 minutes there, and d9b4a01 about 113, within the 2-hour limit but over the aim, so
the aim holds on this machine and not on every machine that CI may use. The six-CPU runs of
release 1.2 and of d9b4a01 took 21 minutes 37 seconds and 23 minutes 13 seconds, within the aim of
30 minutes for the whole CI run.

What was run for this state
---------------------------

The CI command (``make lint test elab coverage formal mutants``) ran through ``.ci/run`` on clean
clones with an empty HOME, as the table of "Measured runs" gives. The runs of d9b4a01 on two and on
six CPUs are of the RTL of this state, and after them only documents, log excerpts and the sampling
of the read buffer in tb_top changed. Both passed: lint, the matrix of 425 requirements with none
untested, 289 tests of ``make test`` (208 in the simulator and 81 under Verilator) of which 287
passed and top_latency_1000 and hfc_code_rate16 failed as known issues, elaboration, the 58 tests of
the coverage run (lines 99.2%, branches 99.4%, en_get 96.8% and 99.8%, en_host 100% and 99.6%,
en_tier 100% and 99.5%, every unit at 90% or more, 34 points never reached, 63 of 63 cover points),
23 of 23 proof and cover runs, and 48 mutant rows (43 killed, 3 proved equivalent, 2 waived).

The mends at the ports changed the RTL of en_host and en_tier. ``make pnr``, ``make pnr-report``
and ``make eqcheck`` were run for those two units, and ``make synth`` and ``make gate`` for the
whole block on the same RTL (see "Layout, equivalence and gate level" and "Synthesis"). Both
layouts passed every check, both equivalence checks ended in exit 0, and the three gate-level
cases passed and read VERSION as 0x00010002. The synthesis estimate of the whole misses the clock
by 31 ps in en_hfc, en_host meets it alone and en_tier misses it alone by 17 ps on its unchanged
clock path. The other units were neither laid out nor checked again, because their RTL did not
change. ``make perf`` was not run on its own, because ``make test`` runs the same throughput tests
and gave the README's figures in the six-CPU run.

Layout, equivalence and gate level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` synthesizes each unit and lays it out under the OpenROAD flow scripts from
``syn/config.mk`` and ``syn/constraints.sdc`` at 2,083 ps and the WC and BC corners. The ports of a
unit are timed against the clock at one of its own registers (``-reference_pin`` on the clock pin
of its first register that is not a memory macro), which stands for the register at the far end in
the neighbouring unit. Every port check therefore follows the unit's built clock tree at each
corner, with 40% of the cycle outside the unit for setup and 20 ps for hold on every port. Port
paths get no clock reconvergence credit against that register, which cost about 18 ps at WC on
en_merge's port-to-port paths and errs on the safe side. The constraints stop with an error where they
find no such register, and because synthesis reads a failing constraint command as a warning and
goes on, ``make synth`` and ``make pnr`` fail on any such warning of their log but the reading of
``-reference_pin``. Cells keep 10 um off the memory macros,
and the macros are placed so that the router reaches the register file pins on the M3 and M5
tracks.

Hold is repaired three times: by the flow after placement and after the clock tree, once more
behind the tree with a cap of 50% on added buffers (``syn/cts_hold.tcl``), and a third time on the
global routes (``syn/grt_hold.tcl``). The global route estimate overstates the long wires into the
macro pins: once routed, those paths came out at BC up to 50 ps faster than estimated in en_tier
and up to 121 ps in en_dma (99th percentile 40 to 45 ps), against at most 11 to 31 ps on paths
between registers. The third repair therefore adds 50 ps of hold uncertainty on the macro clock
pins, repairs, and removes it again before the constraints are written. Every unit repairs hold to
20 ps beyond the check, except en_rs, en_get and en_dma, which repair to 40 ps, because routing
moved their wide data input paths by more than 20 ps (``syn/config.mk``).

The reset port ``rst_n`` carries a false path in ``syn/constraints.sdc`` up to placement, because
the unbuffered net to thousands of registers would only mislead synthesis and placement. Before
the clock tree is built, ``syn/reset_timing.tcl`` removes the exception, so the release of reset is
timed and repaired from the clock tree on like any other input, as recovery and removal checks at
both corners. Routing and the final report read the constraints without the exception, and
``syn/final_report.tcl`` reports the worst reset path of each check at each corner.
``scripts/pnr_report.py`` reads the flow's reports and fails a unit on a negative slack in any of
its eight columns, a router DRC violation, an unrouted net, a missing report section or a line it
cannot parse.

The table is from ``make pnr`` and ``make pnr-report`` on the current design with the release of
reset timed. Every unit in it routes every net with no DRC violation and has positive slack in all
eight columns. The setup and hold columns give the worst path of each corner over every path group,
reset paths included, and the recovery and removal columns the worst reset path alone. Cell counts
include fill and tap cells, and en_rs has parity buffers of 64 words instead of 256.

============ ========= ====== ======= ===== ======= ======= ======= ======= ======= ======= ======= ======= === ======== ===== ======
Unit         Cells     Macros Area    Util. Setup   Hold    Recov.  Remov.  Setup   Hold    Recov.  Remov.  DRC Unrouted Time  Memory
                              (um2)   (%)   WC (ps) WC (ps) WC (ps) WC (ps) BC (ps) BC (ps) BC (ps) BC (ps)              (min) (GB)
============ ========= ====== ======= ===== ======= ======= ======= ======= ======= ======= ======= ======= === ======== ===== ======
en_host      268,625   4      18,083  49.9  211.3   67.0    211.3   86.1    283.0   12.4    283.0   31.9    0   0        3     -
en_dma       557,734   46     63,167  50.2  215.9   54.6    553.2   126.0   745.5   16.1    881.2   46.2    0   0        14    3.5
en_tier      218,186   59     26,877  45.5  96.7    49.9    353.4   90.4    290.3   13.7    752.8   29.4    0   0        3     -
en_lzc (one) 716,960   56     84,914  44.2  130.6   27.8    325.6   377.0   659.5   10.5    734.8   198.4   0   0        44    3.6
en_stripe    112,888   10     9,056   50.1  358.0   36.5    553.6   94.0    796.8   18.0    889.9   31.1    0   0        2     0.9
en_rs        650,211   16     70,837  45.0  110.8   63.2    374.3   129.6   240.8   18.2    775.8   44.9    0   0        19    4.2
en_get       1,113,909 40     127,001 47.1  28.1    44.5    306.3   289.8   609.9   15.9    687.8   155.1   0   0        15    5.3
en_hfd       606,668   16     69,895  43.9  192.8   39.8    575.0   151.8   819.5   7.9     875.2   68.1    0   0        58    3.1
en_hfc       2,637,054 32     220,159 44.6  93.9    72.3    164.2   218.2   616.8   11.1    616.8   91.4    0   0        29    12.2
en_lzd (one) 419,951   8      40,771  43.9  214.8   63.6    740.5   63.6    737.9   14.1    985.6   14.1    0   0        14    -
en_split     71,349    0      4,789   56.3  118.4   70.2    948.7   90.7    279.2   17.3    1,077.6 28.0    0   0        3     -
en_merge     25,896    0      1,616   55.9  21.5    75.5    964.2   101.6   195.9   18.2    1,079.2 31.9    0   0        2     -
============ ========= ====== ======= ===== ======= ======= ======= ======= ======= ======= ======= ======= === ======== ===== ======

The rows of en_host and en_tier are from new layouts after the changes to the SQ fetch and to the
pool windows, run with ``make pnr UNIT=... PNR_CORES=3`` one after the other on a shared 8-core
machine beside synthesis and equivalence checks. en_tier now holds 59 macros, 48 of them the pool
store. Locally repairable codes changed the RTL of en_rs, en_hfc, en_stripe and en_get, and their
rows are from layouts of that design. The other six rows stand, because the RTL of those units did
not change. Every time is the wall minutes of ``make pnr`` for the unit, synthesis included, and
memory is the peak resident size of the largest process of the run, where it was measured.

The layouts for locally repairable codes ran on a shared 8-core machine whose load average stood
between 9 and 28, at most two at a time. en_hfc ran with ``PNR_CORES=3`` beside en_rs and en_stripe
in turn, and then beside en_get. The others ran with ``PNR_CORES=2``. The first run of en_hfc
stopped when the shared disk filled while the flow copied its routed database, and its
row is from the run after it. en_hfc holds 1,579,041 fill cells of its 2,637,054, and its detailed
route took 12.2 GB. en_get had 13.6 ps of setup slack at WC before the change and now has 28.1 ps,
on the path from the input ``list_seg_len[2]`` to ``cut_seg_left[26]`` in ``u_out.u_wr``.

The other rows ran on the same machine whose load average then stood between 6 and 46, so several
are longer than those of release 1.0 (en_lzc 32 min). en_dma, en_lzc and en_hfd ran with
``PNR_CORES=2``, two at a time, and en_lzd, en_split and en_merge one after another on two CPUs of
their own.

en_get and en_dma failed their first layout on hold alone, with slacks of -5.8 ps at WC and
-4.8 ps at BC from the record data inputs of en_get (rec_dat_data) into its slot table, and
-7.4 ps at BC from the read data inputs of en_dma (m_axi_rdata) into its read buffer. Routing had
taken more than 25 ps from those paths after the last repair on the global routes, so both units
now repair hold to 40 ps, as en_rs does. They were first laid out again from their placement by
the flow's own steps from the clock tree on. A full ``make pnr`` of each with the margin then gave
the same figure in every column as that layout: en_get in 24 minutes with ``PNR_CORES=2`` (5.8 GB)
and en_dma in 16 minutes on one core (3.6 GB), beside other work, and ``make eqcheck`` proved
both routed netlists again, en_get in its two steps by the make target's defaults in 185 s and
19 s on three threads, en_dma in 105 s. The time of en_dma in the table is that of its first
``make pnr`` run.

``make eqcheck`` proved every routed netlist of the table equal to its RTL, in mode replace with
the synthesis stages as hints and the macros compared at their pins. Only exit 0 counts as a proof.
The checks of en_host and en_tier are those of their new layouts, run with ``make eqcheck
UNIT=... JOBS=2`` beside the layout of en_tier and synthesis, in 30 s and 25 s of the target. The
checks of en_stripe, en_rs, en_get and en_hfc are those of their layouts for locally repairable
codes, run with the target's defaults, with ``JOBS=2`` beside a layout or the check of en_hfc, and
en_hfc's with ``JOBS=3`` beside the layout of en_get. The target took 31 s for en_stripe, 110 s for
en_rs, 132 s for en_get and 608 s for en_hfc. The other rows are those of the layouts in the table
above. Times and memory are the checker's own.

========= ===== ========= ========================= ===========
Unit      Boxes Check (s) Registers (RTL / netlist) Memory (GB)
========= ===== ========= ========================= ===========
en_host   4     24        21,192 / 20,577           1.6
en_dma    46    80        35,726 / 34,770           2.4
en_tier   59    24        10,581 / 10,263           1.3
en_lzc    56    735       31,486 / 30,800           3.5
en_stripe 10    28        7,680 / 7,459             0.8
en_rs     16    105       20,084 / 20,073           2.6
en_hfd    16    161       27,808 / 27,492           2.6
en_lzd    8     153       13,916 / 13,764           2.8
en_split  0     11        6,444 / 6,444             0.5
en_merge  0     6         1,675 / 1,609             0.3
en_get    40    121 + 9   56,252 / 53,529 / 53,449  4.6
en_hfc    32    576 + 28  122,143 / 118,265 /       13.7
                          118,265
========= ===== ========= ========================= ===========

The first checks of en_get and en_hfc, in one step, were stopped unfinished after 1,020 s and
960 s, each beside other layouts and checks. en_get was then proved in two steps through the
netlist that synthesis handed to the layout (``make eqcheck UNIT=en_get EQ_STEPS=en_get
EQ_WALL=3600``): the RTL against that netlist in mode replace in 467 s, and that netlist against
the routed one in mode strict, register by register, in 29 s. The two steps are now the default for
en_get, and on the current RTL they took 121 s and 9 s, which its row gives with the registers of
the RTL, the synthesized and the routed netlist. en_hfc, with about 118,000 registers
twice as many as en_get, was proved the same way: an earlier two-step run beside other layouts was
stopped in its first step after 2,880 s, and the two jobs that ``make eqcheck UNIT=en_hfc
EQ_STEPS=en_hfc EQ_WALL=7200 JOBS=3`` writes then ran one after the other with a budget of
7,700 s, the RTL against the synthesized netlist in 1,878 s and that netlist against the routed
one, register by register, in 75 s. Synthesis had removed 3,637 register bits as constant or
unused and merged 471, so the first step cannot pair registers. Its peak of 12.7 GB was mostly the
check of the certificate. Those two jobs were run by hand in the unit's folder. On the current
RTL, ``make eqcheck UNIT=en_hfc JOBS=3`` ran both steps end to end on a less loaded machine, in
576 s and 28 s with a peak of 13.7 GB, as its row gives.

``make gate`` ran the synthesized en_top of ``make synth`` on the current RTL (2,297,259 cells,
en_hfc and en_hfd included) from unknown register values with the kit's cell models and without
cell delays, on three cases. top_gate_put_get stores 6,000 bytes of random data as a raw block in
an LZ4 tier with RS(4,2) and 4 KiB units, and reads them back with data shard 1 named lost.
top_gate_arc stores 12,000 bytes of log text with the same code in a tier with FORMAT set, where
en_hfc recodes its one block from 6,438 to 4,853 bytes of payload and sets the archive bit of its
header. Its GET names data shard 0 lost, so the header and descriptor that en_hfd reads inside
en_get are rebuilt from parity. top_gate_arc also waits for ARC_BUSY to show en_hfc busy during
the PUT and en_hfd busy during the GET, which it read at cycles 2,021 (0x01) and 5,703 (0x10), and
reads the register as 0 at the end. top_gate_lrc stores 21,000 bytes of random data as a raw block
in an LZ4 tier with the LRC(12,2,2) test profile and 4 KiB units, so that data shards 0 to 5 hold
data and 6 to 11 are empty. Its GET names data shard 2 lost, which local row 0 rebuilds from data
shards 0, 1, 3, 4 and 5 and local parity shard 12. The CQ entry gives that survivor set in result
bits 51:32, and decode phase A read exactly those six units (21,056 bytes, ``READ_CHECK``). Every
case ends by reading VERSION as 0x00010002. All three passed with every expected memory line
matched, and every control output of both ports was known on every cycle after reset.

=================== ============ ============= =================== ==========
Test                Passed at    Memory lines  Cycles after reset  Wall (s)
                    cycle                      with known outputs
=================== ============ ============= =================== ==========
top_gate_put_get    2,757        325 of 325    2,739               33
top_gate_arc        7,853        401 of 401    7,835               62
top_gate_lrc        6,362        923 of 923    6,344               50
=================== ============ ============= =================== ==========

The target fails when any case fails. The first case compiles the netlist and keeps its image,
from which the others start, so only the first time includes the compile. The whole run took
145 s (``make gate``, on CPUs shared with other work). On the netlist of release 1.2 before the
changes to the SQ fetch and the pool windows the cases had passed at cycles 2,765, 7,863 and 6,372,
and on that of the run with VERSION 1.1 at the same cycles in 253 s, with a peak of 4,145 MB. In RTL simulation
(``make test``) top_gate_lrc passes at cycle 6,400 and top_gate_put_get at 2,768. On the netlist
of the state before locally repairable codes (2,277,191 cells), top_gate_put_get had passed at
cycle 2,802 and top_gate_arc at 7,873, the whole run in 143 s on six CPUs shared with other work
(``taskset -c 2-7 make gate``). Before the reads of ARC_BUSY, on the netlist of 2,273,213 cells,
top_gate_arc had passed at cycle 7,835 and the whole run had taken 264 s on two CPUs of its own.
The testbench leaves its probes of names inside en_get out of this run (``TB_NETLIST``), because
the netlist does not keep them. Its count of phase A reads is taken at the memory model's port, so
it runs on the netlist too.
