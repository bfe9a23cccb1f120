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
is run and reported, and does not fail the run.

======================== ======== ================================================================
Level                    Tests    Contents
======================== ======== ================================================================
common library           13       RAM wrappers (flop and macro builds), FIFO, CRC32C against the
                                  crc32c package, all GF(2^8) products against galois, arbiters,
                                  one-hot select, packer, realigner, register slice
en_host                  12       register map and context RAM, doorbells, WRR, CQ order and
                                  phase, full rings and job table, drain, MSI and coalescing, ring
                                  errors, INVALID, read-path routing
en_dma                   14       random clients against an AXI4 memory with reordering, errors,
                                  interleaving, deep and slow memories, throughput, 64 read slots,
                                  a client that holds its credit, both list walker ports under
                                  contention and with 1-byte and 16-byte entries
en_tier                  18       tier rule, admission checks, pools, refill, aborts, clock,
                                  MIGRATE admission, TOO_LARGE on clen, arbitration with PUT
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
en_stripe, en_rs         12       layout, parity against galois, CRCs and record for RS(4,2) to
                                  RS(16,4) and k = 1, DR-7 edges, coefficient writes while busy,
                                  rebuild of 1 to 4 erasures and check against galois, singular
                                  matrices of a non-Cauchy profile, inverse cache and profile
                                  reload, bank borrowing by role, MIGRATE objects
en_get                   15       control part against a memory model (record, verify, early
                                  phase A and its restart, singular results, phases, scrub,
                                  overlap of jobs), output part with stand-in engines (parsing,
                                  order, faults, destination alignment, rate)
top level                64       the cases of ``doc/spec/testplan.rst``: PUT, GET, SCRUB and
                                  MIGRATE with errors, resets and the throughput runs,
                                  constrained-random traffic over all four calls, and the
                                  gate-level case
======================== ======== ================================================================

Every top-level test runs from one build of the top-level testbench, and takes its settings as
plusargs from its test file under ``dv/tb/tests/``. Each expectation file the model writes ends in
a count line, and a reader of the testbench fails the test on a missing or empty file, a line that
does not parse, or a count that does not match. One test fails and is marked known (top_latency_1000,
which has no customer target). The known-issues document lists it.

Proofs
------

``make formal`` runs every proof under ``formal/``. Each proof property is an immediate assertion in
a formal wrapper and is also written as a concurrent assertion in the unit's bound checker, so it
runs in every simulation too. CI does not run ``make formal``. In the en_rs proofs the inverter's
singular flag is a free input, which over-approximates the design, so the inverter itself is checked
only in simulation, and the room of the check-result buffer is proved only to the bounded depth. The
en_tier proof is inductive. Its wrapper follows one buffer and also asserts the invariants that tie
the store pointers and counts, the return counts, the refill tags and lanes, the job and set
records, the allocation and the mover to each other, and the bound checker holds those of the design
as concurrent assertions. Its cover run reaches an allocation, an abort, a release, a move back to
the store and a take of a returned buffer, the last at step 37. The en_host proof was run again with
read-path requests in its environment, and the en_common and en_dma proofs after their changes.

=========== ============================================================ ========== ===========
Proof       Property                                                     Engine     Depth
=========== ============================================================ ========== ===========
en_merge    every block of every object is delivered once and in order,  smtbmc     13
            over two objects (8-byte words, three blocks)
en_tier     a free buffer is never owned by two jobs, a release gives    smtbmc     unbounded
            it to software, an abort returns all of its buffers (2       (k-ind.)   (induction
            pools of 4 store entries, 2 sets of 20 slots, 4 jobs of up              depth 6)
            to 3 buffers, 2 refill commands and beats)
en_dma      each AXI ID returns its bursts to their owners in order,     smtbmc     unbounded
            and no tag is lost                                           (k-ind.)   (induction
                                                                                    depth 4)
en_rs       a parity bank is never written while it still owes parity    abc pdr    unbounded
            reads, for the encoder and the decoder role, and no role     and smtbmc (bmc 29)
            takes the other's bank while the other has a job in
            progress
en_host     a queue with DRAIN set has no job in flight 28 cycles later  smtbmc     64
            (8 queues, 2 job slots, PUT and read-path requests answered
            after one cycle)
en_common   FIFO, arbiter, packer and realigner invariants               smtbmc     24
=========== ============================================================ ========== ===========

Mutants
-------

``make mutants`` applies one-line faults to copies of the tree and runs the owning unit's tests on
each copy. ``scripts/mutants.py draw`` drew the lines once with shuf on a fixed seed, half of them
from control logic, and picked each fault from a fixed operator list. The table
``dv/mutants/table.tsv`` was committed before any run, and it lists these deliberate test bugs with
their old and new text and the tests that run against them. A row leaves the table only when it
does not build or its line is gone, and later draws only add rows. A mutant is killed when one of
its tests fails through a check, an assertion or the cycle watchdog. A wall-clock time-out is no
kill. A survivor needs a new test or a proof of equivalence, and at most two may be waived, each
with a reason in ``dv/mutants/waivers.txt``. ``dv/mutants/units.txt`` names the units whose rows
run in CI, which today is every built unit.

The table holds 38 rows: 26 of the first draw of 30, the shares of en_lzd (M32 to M35) and en_get
(M38 to M41) drawn when their tests first passed, and replacements for rows whose lines are gone
(M31 for M22, M36 for M30, M37 for M12 and M42 for M06). In the last run of every row
(``make mutants``), 34 were killed, two were proved equivalent by eqy (``scripts/mutants.py
prove``, recorded in ``dv/mutants/equivalent.txt``; M27 was proved again on the current en_lzc
encoder, 1,600 partitions) and two are waived. M13 first survived and was killed by a new test of
back-to-back register reads. M41 survived until get_out_tails added objects cut inside a block
header, and M37 until en_rs_decode_flush swept a coefficient write across a cache insert.

Coverage
--------

``make coverage`` builds the top-level testbench once under Verilator with line and branch coverage
of the RTL and the checkers' assertions, runs the top-level tests on it and merges the data. Two
checkers are left out of that build, as the script says (Verilator refuses one, and checks the
other's deferred assertion as an immediate one). The testbench, checkers and macro models are not
measured. The last complete run, before the read path was added, covered 97.5% of lines and 97.9%
of branches over the 35 PUT tests that then passed under Verilator. top_no_buffer and top_perf,
the two tests that stopped at reset under Verilator, now pass in ``make coverage``. A run over
every top-level test of the current design was started and stopped unfinished, because its build
and tests take more than an hour on a loaded machine, so the coverage of the read path is not
known.

Synthesis
---------

``make synth`` synthesizes en_top for the slow corner of ASAP7 (RVT cells, SS libraries) against
``syn/constraints.sdc``, which sets the 2,083 ps clock with 50 ps of uncertainty and leaves 60% of
the cycle to the block at every port. The memory macros enter as library cells. The units below
are kept as modules of their own so that the cell report splits by unit, and logic is not
optimized across their ports. ``make synth SYNTH_KEEP=`` builds the same design flat. The clock
figures are the synthesis estimate of the layout (wires, clock tree and port buffers). No layout
has been made, so timing after routing is not known.

========== ========= ========= ========= ====== ============
Unit       Instances Cells     Registers Macros Target name
========== ========= ========= ========= ====== ============
en_host    1         129,418   31,508    0      make synth
en_dma     1         169,304   46,834    48     make synth
en_tier    1         42,331    9,528     19     make synth
en_split   1         23,180    6,341     0      make synth
en_lzc     4         541,556   107,008   224    make synth
en_merge   1         8,156     1,590     0      make synth
en_stripe  1         32,920    7,259     8      make synth
en_rs      1         135,244   21,806    16     make synth
en_get     1         123,918   27,968    24     make synth
en_lzd     2         204,686   27,038    16     make synth
en_top     1         98        2         0      make synth
========== ========= ========= ========= ====== ============

The en_lzc and en_lzd rows count all their engines, and the en_top row holds the reset
synchronizer and the glue between units.

================================ ============================================= =====================
Figure                           Measured                                      Target name
================================ ============================================= =====================
en_top flat                      1,403,243 cells, 287,198 registers, 355       make synth SYNTH_KEEP=
                                 macros, clock met with 69 ps to spare
en_top with the units kept       1,410,811 cells, 286,882 registers, 355       make synth
                                 macros, clock missed by 84 ps
================================ ============================================= =====================

The latest path of the flat build runs in en_lzd's parser from ``pr_pos[8]`` to ``pr_pos[5]``.
With the units kept, the clock is missed on the same parser cone (``pr_pos[8]`` to the literal run
FIFO), on the en_lzc encoder path from ``enc_parts`` to ``enc_bytes`` (49 ps in an earlier run of
the same en_lzc), whose cone holds two 17-bit sums and a compare in series, and by 21 ps on the
reset release from the synchronizer into the fourth en_lzc. Both units meet the clock when
synthesized alone (en_lzd by 68 ps, en_lzc by 62 ps). These paths are listed in the known issues.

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

What is not run
---------------

The layout, the equivalence check of the netlists and the gate-level simulation are not run.
