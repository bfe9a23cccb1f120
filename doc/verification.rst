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
time"); ``scripts/run_tests.py NAME`` runs tests one after another outside make.

======================== ======== ================================================================
Level                    Tests    Contents
======================== ======== ================================================================
common library           13       RAM wrappers (flop and macro builds), FIFO, CRC32C against the
                                  crc32c package, all GF(2^8) products against galois, arbiters,
                                  one-hot select, packer, realigner, register slice
en_host                  13       register map and context RAM, doorbells, WRR, CQ order and
                                  phase, full rings and job table, drain, MSI and coalescing, MSI
                                  context reads behind fetches, ring errors, INVALID, read-path
                                  routing
en_dma                   14       random clients against an AXI4 memory with reordering, errors,
                                  interleaving, deep and slow memories, throughput, 64 read slots,
                                  a client that holds its credit, both list walker ports under
                                  contention and with 1-byte and 16-byte entries
en_tier                  20       tier rule, admission checks, pools, refill, aborts, clock,
                                  MIGRATE admission, TOO_LARGE on clen, arbitration with PUT, the
                                  FORMAT bit in plans and MIGRATE results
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
en_stripe, en_rs         15       layout, parity against galois, CRCs and record for RS(4,2) to
                                  RS(16,4) and k = 1, DR-7 edges, coefficient writes while busy,
                                  a stalled write client, rebuild of 1 to 4 erasures and check
                                  against galois, row exchanges in the inverter, singular matrices
                                  of a non-Cauchy profile, the inverse table over all 256 inputs,
                                  inverse cache and profile reload, bank borrowing by role,
                                  MIGRATE objects
en_get                   30       control part against a memory model (record, verify, early
                                  phase A, its restart and its bank wait, skipped early starts,
                                  singular results, phases, scrub and its report write errors,
                                  record and request faults, empty shards, overlap of jobs),
                                  output part with stand-in engines (parsing, order, faults,
                                  destination alignment and write errors, a slow destination,
                                  rate), en_hfd in its place with objects coded by the model
en_hfc                   15       fill side against the model (classes, histograms, codes of one,
                                  none and 256 symbols, the 11-bit limit, sort ties), whole unit
                                  against the model with every output block decoded again by the
                                  second decoder and the lz4 library, forms kept and coded, blocks
                                  already archived, bad framing, aborts, MIGRATE objects between
                                  PUTs, a passing block behind a coded one, pass-through and rate
en_hfd                   12       tables and symbol decoders (codes, kinds 3 to 5, 7 and 8, flush,
                                  rate), whole unit against the model: round trips, a block of
                                  every rejection kind, 1,000 random payloads under a valid
                                  header within the cycle bound, mixed objects, framing, aborts
                                  and rate
top level                75       the cases of ``doc/spec/testplan.rst``: PUT, GET, SCRUB and
                                  MIGRATE with errors, resets and the throughput runs,
                                  constrained-random traffic over all four calls, the same for
                                  archive tiers (PUT, GET clean, degraded and with CRC failures,
                                  MIGRATE in both directions and between archive tiers, SCRUB,
                                  DMA errors, AR-1's drain cases, stripe edges after coding,
                                  reset, random traffic, throughput), and the gate-level case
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
minutes of wall time. Each proof property is an immediate
assertion in a formal wrapper and is also written as a concurrent assertion in the unit's bound
checker, so it runs in every simulation too. In the en_rs proofs the inverter's singular flag is a
free input, which over-approximates the design, so the inverter itself is checked only in
simulation, and the room of the check-result buffer is proved only to the bounded depth.

The en_tier proof is inductive. Its wrapper follows one buffer and also asserts the invariants that
tie the store pointers and counts, the return counts, the refill tags and lanes, the job and set
records, the allocation and the mover to each other, and the bound checker holds those of the
design as concurrent assertions. The wrapper's buffer totals were widened from 3 to 8 bits for this
proof, because eight copies of the followed buffer counted as none in the earlier bounded runs. Its
cover run reaches an allocation, a release, an abort, a move back to the store and a take of a
returned buffer, the last at step 37. A copy in which an abort does not return a job's buffers fails
the induction.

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
at the earliest. Each frame of the bounded run past 30 cost 25 to 60 s of one core with plain bmc3,
and the run reached frame 32 after 240 s, so depth 33 is what the 400 s per task and the 1,200 s of
the coders' proofs allow. It checks the first words of the coded block and everything ahead of it.
The rest of the coded block, the block behind it and the second object are checked in simulation
only (doc/known_issues.rst). PDR ran for 7 minutes on the pass task of the earlier set without
closing it, and a run of the coded task with every model wait removed was no faster.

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

The wall times below are those of one ``make formal`` run on 8 cores shared with simulations
(load average about 40), 6 minutes 18 seconds in all.

=========== ============================================================ ========== =========== ========
Proof       Property                                                     Engine     Depth       Time
=========== ============================================================ ========== =========== ========
en_merge    every block of every object is delivered once and in order,  smtbmc     13          205 s
            over two objects (8-byte words, three blocks)
en_tier     a free buffer is never owned by two jobs, a release gives    smtbmc     unbounded   99 s
            it to software, an abort returns all of its buffers (2       (k-ind.)   (induction
            pools of 4 store entries, 2 sets of 20 slots, 4 jobs of up              depth 6)
            to 3 buffers, 2 refill commands and beats)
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
and not from the run above. The engine settings of coded, reject and the bounded en_rs run have
changed since (see "Proof engines"). The cover runs of en_dma, en_merge, en_rs and en_tier pass in
the ``make formal`` run above. Each proof property has a concurrent assertion of the same name or
content in the unit's checker:

=========== ===================================================== =================================
Proof       Properties of the wrapper                             Concurrent assertions
=========== ===================================================== =================================
en_tier     a_alloc_free, a_take_returned, a_move_returned,       en_tier_pool_chk: a_alloc_free,
            a_sw_absent, a_block_once, a_return_once, a_job_once  a_move_returned, a_refill_unowned,
                                                                  a_block_count, a_ret_count,
                                                                  a_jrel_all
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
relation and the followed buffer stay in the wrapper only.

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
line, and the nearest line with the same text stands for it. A mutant is killed when one of its
tests fails through a check, an assertion or the cycle watchdog. A wall-clock time-out is no kill.
A survivor needs a new test or a proof of equivalence, and at most two may be waived, each with a
reason in ``dv/mutants/waivers.txt``. ``scripts/mutants.py prove`` runs eqy on the mutated module,
which matches registers by name. A mutant that only changes a value a register holds while nothing
reads it is proved with ``--register`` and ``--when`` instead. Both modules are flattened, their
flip-flops become inputs and outputs, and one cycle is checked with the same inputs and state in
both copies, except that the named register may differ where the condition does not hold. The
outputs and the next state must agree, the named register included wherever the condition holds in
the next cycle, so two copies that start in the same state never differ.

The table holds 44 rows, 22 in control logic and 22 in data logic: 26 of the first draw of 30, the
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

Across the table that makes 39 killed, three proved equivalent and two waived.

Coverage
--------

``make coverage`` builds each testbench once under Verilator with line and branch coverage and with
its assertions, runs every unit and top-level test but the five throughput runs below from that
build with the seed, random initial state and plusargs that ``make test`` gives it, merges the data
and reports lines and branches per unit of ``rtl/``. It fails on a failing test, a test without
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

The coverage run holds only the tests of ``dv/coverage.txt``, 56 of the 245 tests that the two
lists above leave in, on 20 of the 33 testbenches. ``scripts/coverage.py --choose`` wrote that list
from the per-test data of a complete coverage run (``make coverage COVERAGE_ALL=1``, which runs
every test but the nine throughput runs) by a greedy set cover: the next test is the one that
reaches new line, branch or cover points at the least cost per point, its cost being its run's
seconds and, for a testbench not yet built, that build's seconds, and a test that the others make
redundant is then dropped. The data was that of the CI run of this state on 8 CPUs (244 tests with
data, hfc_code_rate16 a known failure). Its report over all 244 tests and the report of the same
data over the 56 (``scripts/coverage.py --report --all`` and ``--report``) both give 1,800 of 1,814
lines and 3,184 of 3,202 branches, the same figure for every unit, the same 32 points never
reached and all 44 cover points hit. The 56 runs took 707 s of the 5,005 s of the coverage runs of
that CI run and their 20 builds 2,852 s of the 3,493 s of builds (wall seconds of each job on the
loaded machine). Every test of the 189 left out still runs in ``make test``. A change of the RTL or
of the tests can reach a point that only a test outside the list reaches, so after one the complete
run and ``--choose`` are run again and the new list is committed.

In that CI run every test passed under coverage with the figures below. The 44 cover points are the
18 of the test plan's table, the archive points of the unit testbenches and the checkers' cover
statements, and every one was hit.

========== ================ ================ ==============
Unit       Lines            Branches         Target name
========== ================ ================ ==============
common     69/69 (100%)     138/138 (100%)   make coverage
en_dma     86/86 (100%)     206/206 (100%)   make coverage
en_get     200/206 (97.1%)  555/556 (99.8%)  make coverage
en_hfc     228/233 (97.9%)  429/438 (97.9%)  make coverage
en_hfd     165/167 (98.8%)  333/338 (98.5%)  make coverage
en_host    161/161 (100%)   251/252 (99.6%)  make coverage
en_lzc     238/238 (100%)   313/314 (99.7%)  make coverage
en_lzd     137/137 (100%)   316/316 (100%)   make coverage
en_merge   13/13 (100%)     52/52 (100%)     make coverage
en_rs      340/341 (99.7%)  235/236 (99.6%)  make coverage
en_split   12/12 (100%)     46/46 (100%)     make coverage
en_stripe  48/48 (100%)     106/106 (100%)   make coverage
en_tier    103/103 (100%)   204/204 (100%)   make coverage
total      1,786/1,800      3,152/3,170      make coverage
           (99.2%)          (99.4%)
========== ================ ================ ==============

Verilator counts a block of statements as one line point and each arm of an if or case statement
as one branch point, so the totals are far below the line count of the sources. No unit is under
90%. Of the 32 points never reached, the 11 below were analysed before the archive format. The 21
others lie in en_hfc (14) and en_hfd (7), and ``build/coverage/missed.txt`` lists them. They have
not been analysed yet. None of the 32 is left out of the figures:

=================================== ============================================================
Point                               Reason it is not reached
=================================== ============================================================
en_get_ctl_fin.v:163, else arm      both decode queues hold two entries and there are two slots
                                    with at most one entry each, so a queue is never full
en_get_ctl_pha.v:214,               default arms of state machines that use all eight codes
en_get_ctl_phb.v:221,
en_get_ctl_ver.v:159
en_get_ctl_fin.v:167,               default arms of state registers that are reset and loaded
en_get_ctl_rec.v:157,               only with named states
en_get_ctl_phb.v:444
en_host_regs.v:263, false arm       with 64 queues a six-bit queue field is always below QUEUES
en_lzc_parse.v:613, saturation      a 64 KiB block has at most 65,794 bytes of LZ4, far below the
                                    saturation point of the 18-bit size estimate
en_rs.v:564, empty take             the decoder's drain takes only banks of rebuild stripes, which
                                    hold 1 to 4 rows, and check stripes free their bank without a
                                    drain
en_rs_ginv.v:266, default arm       the case lists all 256 input values
=================================== ============================================================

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
en_host    1         71,160    16,628    4      make synth
en_dma     1         148,106   38,472    70     make synth
en_tier    1         41,434    9,535     19     make synth
en_split   1         23,496    6,388     0      make synth
en_lzc     4         589,632   123,072   224    make synth
en_merge   1         7,413     1,375     0      make synth
en_hfc     1         743,560   114,854   32     make synth
en_stripe  1         33,968    7,447     8      make synth
en_rs      1         125,308   20,077    16     make synth
en_get     1         118,640   25,633    24     make synth
en_hfd     1         134,939   27,495    16     make synth
en_lzd     2         223,876   27,530    16     make synth
en_top     1         100       2         0      make synth
========== ========= ========= ========= ====== ============

The en_lzc and en_lzd rows count all their engines, en_get's row leaves out en_hfd, which sits in
it, and the en_top row holds the reset synchronizer and the glue between units. In all, en_top has
2,261,632 cells, 418,508 registers and 429 macros, and the estimate misses the clock by 214 ps.
The latest path runs in the classifier of en_hfc's encoder (en_hfc_class at 16 lanes), from
``pos_near`` to ``lit_len``. Synthesized alone (``make synth TOP=en_hfc TOP_F=rtl/en_hfc.f``),
en_hfc meets the clock with 89 ps to spare on a path of the same classifier, and en_hfd (the same
with ``TOP=en_hfd``) with 41 ps on a path from the rebuild's sequence rotation to the credit of a
literal decoder. en_hfc holds 744,599 cells alone, 114,835 of them registers, of which the 12
stream histograms of its fill side take about 44,000.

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
SQ head, CQ tail, phase                     1,600  flops compared for every queue in every cycle
unissued and in-flight counts, room,        3,584  flops several queues updated in one cycle,
coalescing count, deadline                               deadlines compared in every cycle
ring error and lost index                   1,088  flops written by the error logic while the
                                                         register path owns the RAM write port
job table, 16 slots                         3,632  flops up to six writers per cycle, every slot
                                                         compared in every cycle
FIFOs                                       2,572  flops en_fifo, under the wrapper's threshold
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
is not in it, such as a new test, starts first). The setup comes first: the prep of every case, each
testbench's build for Poppy (a run without plusargs, which leaves the image in the simulator's
cache) and each testbench's coverage build (verilated and compiled in one job, keyed by its build
and its longest run, so that tb_top's, the longest chain of the run, starts at once). No run starts
before the setup has ended, because make starts a job whose prerequisites are not ready only after
it has started every other job it can: in an earlier two-core run, where the runs waited on their
own prep only, the throughput runs started after 40 minutes. The proofs and mutant rows need no
setup and fill the CPUs meanwhile where the setup leaves some free. Tests whose prep commands are the same share one prep folder
(``build/prep/``), which ``make test`` and ``make coverage`` both link into each run folder. The
run-time library of Verilator is compiled once, by the first testbench that needs it, for all of
them. Each simulation runs on one thread (``--threads 1``), because Poppy otherwise starts a thread
for every CPU of its mask in every job.

Where the CPU goes
~~~~~~~~~~~~~~~~~~

On two CPUs the wall time is the CPU time of all jobs over two, so the parts are given as the sum
of their jobs' seconds. The figures are of the two-core run of 56c67aa below (``taskset -c 0,1
bash .ci/run`` on a clean clone with an empty HOME), in which each job had one CPU:

================================== ====== =========== ==============================================
Part                               Jobs   Seconds     Largest
================================== ====== =========== ==============================================
Runs of ``make test``              254    5,496       top_perf_arc 417 s, top_perf_arc_get 279 s,
                                                      top_arc_random_2 255 s; the 78 on tb_top
                                                      5,136 s
Coverage runs                      56     947         top_arc_stripe_edges 121 s, top_arc_migrate
                                                      115 s, en_stripe_stall 102 s (at -O0)
Coverage builds                    20     1,854       tb_top 716 s, tb_en_hfc 155 s, tb_en_hfc_code
                                                      130 s
Preps of the cases                 176    768         top_perf_arc_get 41 s, top_perf_arc 39 s
Simulator builds                   33     35          tb_top 5 s
Proof tasks                        20     1,962       en_hfd_reject 323 s, en_rs_bmc 271 s,
                                                      en_hfc_coded 257 s
The rest                           -      1,375       mutant rows, lint, the model's self-test, the
                                                      reports and the two known failures
Total (CPU of the run)             -      12,437      11,971 s user, 465 s system
================================== ====== =========== ==============================================

The setup took the first 26 minutes. On two CPUs it fills both, so the proofs and mutant rows
ran after it, and the tests and coverage runs after them from minute 46 on.

The cuts of this state, none of which drops a test from ``make test``, shortens a case, eases a
proof depth or a coverage goal, or removes a mutant row:

- The coverage run holds the 56 tests of ``dv/coverage.txt`` on 20 testbenches instead of 245 on
  33, with the same figure on the same data (see "Coverage"). In the CI run of the state before,
  the 189 tests left out took 4,298 s of the 5,005 s of coverage runs and their 13 testbenches 641 s
  of the 3,493 s of builds.
- A testbench whose coverage runs take less than a quarter of its build by ``scripts/seconds.txt``
  is compiled at ``-O0`` throughout (every chosen testbench but tb_top and en_rs_dec_tb). tb_en_hfc
  built in 137 s instead of 302 s on one core, and its three chosen runs took 37 s instead of 11 s.
- The memory model of tb_top writes a full line in one step and picks a due response without
  building a queue, the testbench reads a completion ring again only after the memory has been
  written, and the final memory check compares whole lines first. A warm comparison of
  top_rs83_u16k gave 6.2 to 6.8 s against 7.5 to 7.9 s before. The checkers are about 34% to 43%
  of a top-level simulation (top_rs83_u16k and top_arc_get without them), and the archive
  checkers cost nothing measurable.
- The reference model computes the CRC32C of long buffers in numpy lanes, and splits, counts,
  packs and decodes archive streams with numpy, with every file of all 176 preps byte-identical
  to before. The 176 preps took 1,121 s before and 1,048 s after on a loaded machine.
- ``scripts/seconds.txt`` holds every test and coverage run with its seconds from the CI run of
  the archive format, so that the archive tests no longer count as new jobs and start first.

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

Each on a clean clone with an empty HOME, on the 8-core machine shared with other work, so every
wall time is an upper bound for a machine of its own:

========================================= ======= ============ ========== =====================
Command                                   Commit  Wall         CPU        Result
========================================= ======= ============ ========== =====================
``bash .ci/run`` (8 CPUs)                 ef7f69c 55 min 53 s  22,775 s   passed, before the cuts
``taskset -c 0,1 bash .ci/run`` (2 CPUs)  56c67aa 104 min 21 s 12,437 s   passed
========================================= ======= ============ ========== =====================

The two-core run had layouts, an equivalence check and proofs of other work on two to six of the
other CPUs for most of its first 75 minutes. It is within the 2-hour limit by about 15 minutes and over the
aim of 75 minutes by 29. The per-job seconds of the same tests in the 8-CPU run were about 1.9
times those of the two-core run, so its CPU figure and the two-core one are not comparable as they
stand. No 8-CPU run was made of this state, so the aim of 30 minutes on eight cores is not
measured. The seconds of the first table are wall seconds of each job, every one of which ran on
a CPU of its own, and "the rest" is the CPU of the run less their sum.

What was run for this state
---------------------------

The CI command (``make lint test elab coverage formal mutants``) ran through ``.ci/run`` on a clean
clone of 56c67aa with an empty HOME on two CPUs (``taskset -c 0,1``) and passed in 104 minutes 21
seconds with 12,437 s of CPU: lint, the matrix of 392 requirements, 254 tests of ``make test`` of
which 252 passed and top_latency_1000 and hfc_code_rate16 failed as known issues, elaboration, the
56 tests of the coverage run (lines 99.2%, branches 99.4%, en_hfc 97.9% and 97.9%, en_hfd 98.8% and
98.5%, every unit at 90% or more, 44 of 44 cover points), 20 of 20 proof and cover runs, and 44
mutant rows (39 killed, 3 proved equivalent, 2 waived). After that run, only documents and the
engine settings of three proof tasks changed, and those tasks were run on their own (see "Proof
engines"). No 8-CPU run was made of this state. The RTL and the layout settings are those of the
previous state, so ``make synth``, ``make gate`` and the layouts of the table below stand, and this
state ran ``make pnr`` again for en_get and en_dma only and ``make eqcheck`` for en_hfc (its two
jobs by hand), en_get and en_dma. ``make perf`` was not run on its own, because ``make test`` runs
the same throughput tests and gave the README's figures.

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
20 ps beyond the check, and en_rs to 40 ps, because its input data paths moved by up to 23 ps in
routing.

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
en_host      226,538   4      15,408  50.0  78.0    72.5    78.0    90.9    214.0   16.5    214.0   33.3    0   0        6     1.5
en_dma       557,734   46     63,167  50.2  215.9   54.6    553.2   126.0   745.5   16.1    881.2   46.2    0   0        14    3.5
en_tier      151,237   19     14,248  48.5  86.5    47.2    319.9   154.0   290.0   16.1    744.4   49.8    0   0        7     1.1
en_lzc (one) 716,960   56     84,914  44.2  130.6   27.8    325.6   377.0   659.5   10.5    734.8   198.4   0   0        44    3.6
en_stripe    112,027   10     8,997   49.7  340.7   46.8    677.4   79.4    784.1   17.3    941.7   21.5    0   0        5     0.9
en_rs        629,920   16     70,452  44.8  112.7   48.2    321.9   116.6   240.4   15.0    778.2   50.2    0   0        41    3.8
en_get       1,106,053 40     126,222 47.0  13.6    12.8    227.6   103.2   588.3   12.2    695.5   35.7    0   0        74    5.5
en_hfd       606,668   16     69,895  43.9  192.8   39.8    575.0   151.8   819.5   7.9     875.2   68.1    0   0        58    3.1
en_hfc       2,642,771 32     220,497 44.6  163.0   70.5    266.5   191.9   703.1   6.6     703.1   76.5    0   0        86    12.1
en_lzd (one) 419,951   8      40,771  43.9  214.8   63.6    740.5   63.6    737.9   14.1    985.6   14.1    0   0        14    -
en_split     71,349    0      4,789   56.3  118.4   70.2    948.7   90.7    279.2   17.3    1,077.6 28.0    0   0        3     -
en_merge     25,896    0      1,616   55.9  21.5    75.5    964.2   101.6   195.9   18.2    1,079.2 31.9    0   0        2     -
============ ========= ====== ======= ===== ======= ======= ======= ======= ======= ======= ======= ======= === ======== ===== ======

The times are wall minutes of ``make pnr`` for the unit, synthesis included, on a shared 8-core
machine whose load average stood between 6 and 46, so several are longer than those of release 1.0
(en_lzc 32 min, en_rs 29). The first eight units ran with ``PNR_CORES=2``, two at a time, en_hfc
with ``PNR_CORES=3`` beside them, and en_lzd, en_split and en_merge one after another on two CPUs
of their own. Memory is the peak resident size of the largest process of the run, where it was
measured. en_hfc holds 1,583,938 fill cells of its 2,642,771, and its detailed route took
12.1 GB. The release of reset is now the worst setup-type path of
en_host at both corners (78.0 ps at WC), through a chain of 14 buffers to the completion queue.

en_get and en_dma failed their first layout on hold alone, with slacks of -5.8 ps at WC and
-4.8 ps at BC from the record data inputs of en_get (rec_dat_data) into its slot table, and
-7.4 ps at BC from the read data inputs of en_dma (m_axi_rdata) into its read buffer. Routing had
taken more than 25 ps from those paths after the last repair on the global routes, so both units
now repair hold to 40 ps, as en_rs does. They were first laid out again from their placement by
the flow's own steps from the clock tree on. A full ``make pnr`` of each with the margin then gave
the same figure in every column of the table: en_get in 24 minutes with ``PNR_CORES=2`` (5.8 GB)
and en_dma in 16 minutes on one core (3.6 GB), beside other work, and ``make eqcheck`` proved
both routed netlists again, en_get in its two steps by the make target's defaults in 185 s and
19 s on three threads, en_dma in 105 s. The times in the table are those of the first ``make pnr``
runs.

``make eqcheck`` proved every routed netlist of the table equal to its RTL, in mode replace with
the synthesis stages as hints and the macros compared at their pins. Only exit 0 counts as a proof.
Each check ran with ``JOBS=2`` beside a layout, but en_hfc's with three threads on three cores of its
own, and its time and memory are the checker's own.

========= ===== ========= ========================= ===========
Unit      Boxes Check (s) Registers (RTL / netlist) Memory (GB)
========= ===== ========= ========================= ===========
en_host   4     43        17,873 / 17,276           1.5
en_dma    46    80        35,726 / 34,770           2.4
en_tier   19    54        9,853 / 9,532             1.0
en_lzc    56    735       31,486 / 30,800           3.5
en_stripe 10    35        7,677 / 7,456             0.9
en_rs     16    545       20,060 / 20,049           2.6
en_hfd    16    161       27,808 / 27,492           2.6
en_lzd    8     153       13,916 / 13,764           2.8
en_split  0     11        6,444 / 6,444             0.5
en_merge  0     6         1,675 / 1,609             0.3
en_get    40    467 + 29  55,945 / 53,222 / 53,142  4.7
en_hfc    32    1,878 +   122,137 / 118,258 /       12.7
                75        118,258
========= ===== ========= ========================= ===========

The first checks of en_get and en_hfc, in one step, were stopped unfinished after 1,020 s and
960 s, each beside other layouts and checks. en_get was then proved in two steps through the
netlist that synthesis handed to the layout (``make eqcheck UNIT=en_get EQ_STEPS=en_get
EQ_WALL=3600``): the RTL against that netlist in mode replace in 467 s, and that netlist against
the routed one in mode strict, register by register, in 29 s. Its row gives both times and the
registers of the RTL, the synthesized and the routed netlist. en_hfc, with about 118,000 registers
twice as many as en_get, was proved the same way: an earlier two-step run beside other layouts was
stopped in its first step after 2,880 s, and the two jobs that ``make eqcheck UNIT=en_hfc
EQ_STEPS=en_hfc EQ_WALL=7200 JOBS=3`` writes then ran one after the other with a budget of
7,700 s, the RTL against the synthesized netlist in 1,878 s and that netlist against the routed
one, register by register, in 75 s. Synthesis had removed 3,637 register bits as constant or
unused and merged 471, so the first step cannot pair registers. Its peak of 12.7 GB was mostly the
check of the certificate. The two jobs were run by hand in the unit's folder, not through the make
target end to end.

``make gate`` ran the synthesized en_top of ``make synth`` (2,273,213 cells, en_hfc and en_hfd
included, after the change to en_hfc's classifier and length limit) from unknown register values with the kit's cell models and without cell delays, on two
cases. top_gate_put_get stores 6,000 bytes of random data as a raw block in an LZ4 tier with
RS(4,2) and 4 KiB units, and reads them back with data shard 1 named lost. top_gate_arc stores
12,000 bytes of log text with the same code in a tier with FORMAT set, where en_hfc recodes its one
block from 6,438 to 4,853 bytes of payload and sets the archive bit of its header. Its GET names
data shard 0 lost, so the header and descriptor that en_hfd reads inside en_get are rebuilt from
parity. Both cases passed with every expected memory line matched, and every control output of
both ports was known on every cycle after reset.

=================== ============ ============= =================== ==========
Test                Passed at    Memory lines  Cycles after reset  Wall (s)
                    cycle                      with known outputs
=================== ============ ============= =================== ==========
top_gate_put_get    2,802        325 of 325    2,784               96
top_gate_arc        7,835        401 of 401    7,817               167
=================== ============ ============= =================== ==========

The target fails when either case fails. The first case compiles the netlist and keeps its image,
from which the second one starts, so only the first time includes the compile. The whole run took
264 s on two CPUs of its own (``taskset -c 0,1 make gate``). On the netlist before the change to
en_hfc (2,261,632 cells) the same cases had passed at the same cycles, in 521 s with a peak of
5,057 MB on the loaded machine. The testbench leaves its probes of names
inside en_get out of this run (``TB_NETLIST``), because the netlist does not keep them.
