Known issues
============

This list holds every feature that is not built, every test that fails, every missed target and
every weakness found by a test, a proof, a layout or by reading the design. Work may land with these
entries. A release has none of the first three kinds and no known data corruption or hang.

Features not built
------------------

Every call of the interface document is built, the archive format and locally repairable codes
included. Per-tenant encryption, deduplication fingerprints and bandwidth regulators are later work
of the customer and are not part of any release.

Failing tests
-------------

These tests run in ``make test`` and are marked ``known=`` in their lists, so they do not fail it.

- top_latency_1000: PUT throughput at a memory latency of 1,000 cycles is 27.94 input bytes per
  cycle. The customer's figure of 28 is set at the testbench latency of 120 cycles, where top_perf
  gives 30.98, so this run has no customer target. Each compressor appears to wait one memory
  latency at the start of every block, because en_split issues a block's reads only once a
  compressor is free.

- hfc_code_rate16: the fill of en_hfc (classification and histograms) takes 2:1 blocks at 15.84
  bytes per cycle against the fill budget of 16. The four blocks of the case take 8,287 steps of
  16 bytes, 53 second cycles for steps with more than four sequences (none for runs of 255 in a
  literal length) and 8 cycles of pipeline latency each, 8,372 cycles in all. Because the blocks
  end in partial steps, even a fill without second cycles or latency would give 15.998, so only a
  classifier wider than 16 bytes a step could meet the figure. hfc_code_rate checks a floor of
  15.75, and the unit as a whole codes 2:1 blocks at 10.55 bytes per cycle (hfc_rate), above its
  budget of 8.

Missed targets
--------------

None of the customer's targets is missed (see the README's results). The clock of 480 MHz is met
by the layout of every unit at both corners, and only the synthesis estimate of the whole block
misses it (see below).

Checks not met
--------------

- The full-size synthesis (``make synth``, 2,297,259 cells) misses 2,083 ps by 31 ps by its
  estimate of the layout, on a path in the classifier of en_hfc's encoder from ``slot_cur`` to
  ``lit_len``, in a unit that did not change since its layout met the clock with 93.9 ps to spare.
  Release 1.2 before the changes to the SQ fetch and the pool windows missed by 67 ps in the parser
  of the fourth en_lzc from ``parse_cmp_s8`` to ``parse_start``, a run of that design with VERSION
  1.1 by 128 ps on the same path, and release 1.1 by 42 ps in the parser of the first en_lzd, so the
  estimate of the whole moves by tens of picoseconds with edits elsewhere in the block. The log
  gives only the latest path of the whole, so it shows that no path misses by more than 31 ps, not
  that none misses. The layout of every unit meets the clock at both corners. The classifier
  missed by 214 ps before its later hops were carried on one-hot cursors.
- en_tier synthesized alone (``make synth TOP=en_tier TOP_F=rtl/en_tier.f``) misses 2,083 ps by
  17 ps by its estimate, on the path of its clock from ``clk_inc`` to ``clk_carry``, which did not
  change and met the clock by 18 ps before the pool windows grew. Its layout meets setup with
  96.7 ps to spare at WC. en_host alone meets the clock with 15 ps.
- Before the archive coders, the full-size synthesis (``make synth``) missed 2,083 ps by 68 ps by
  its estimate of the layout, on a path in en_lzc's parser from ``parse_eq_cur`` to
  ``parse_start``. Two rounds of cuts took the miss from 84 to 34 ps while the ports were timed
  against a virtual clock. A change that removed an adder from the parser's path (68 ps),
  synthesis at high effort (111 ps, on the older port model) and synthesis for speed (57 ps) were
  not kept. The layout of one en_lzc meets setup with 112.8 ps to spare at WC, so the estimate is
  the only figure that misses the clock.

Weaknesses
----------

Timing and layout
~~~~~~~~~~~~~~~~~

- Synthesis trades any spare time of a path for smaller cells, so its slack stays near zero however
  short the logic is. The unit figures therefore do not show the margin left for the layout, and
  the layout of each unit is the measure of timing.
- en_merge's ``disp_eng`` to ``disp_ready`` and ``binfo_ready`` and en_split's ``blk_ready`` to
  ``blk_valid`` pass through their interfaces without a register, because their checkers and
  tests require a block's information to be taken in the cycle of its dispatch entry.
- The layout of en_rs uses parity buffers of 64 words instead of 256 (``WORD_W = 7``). The RAM
  wrapper maps every array over 4,096 bits to a full 256-word macro, so the reduced depth saves no
  area in that layout.
- The 50 ps of extra hold margin at the macro inputs in layout is a measured figure, not a bound.
  The largest shift from the global route estimate to the routed wire was 121 ps, on a pin that had
  slack to spare. en_rs, en_dma and en_get repair hold to 40 ps, because routing took more than
  25 ps from their input data paths after the last repair, and en_get still came out at 15.9 ps of
  hold at BC. en_hfd's smallest hold slack is 7.9 ps at BC and en_hfc's 11.1 ps.
- The extra hold buffers of en_get took its WC setup slack from 51.6 to 13.6 ps in an earlier
  layout. Its layout with the repair plan has 28.1 ps, on a path from the input ``list_seg_len``
  into en_get_out's writer. In en_host the reset input ends the worst setup-type path at both
  corners (205.8 ps at WC, through an AND gate to the output ``s_axil_awready``), and every layout
  inserts as many hold buffers as the flow's cap allows and relies on ``syn/cts_hold.tcl`` to
  finish the repair.
- The reset tree is built by the flow's repair of the placed design, and its removal slack at BC
  is as low as 14.1 ps (en_lzd). The margin of the hold repair covers it, but no separate margin is
  set for the reset.
- The layout times a unit's ports against the clock at one of its own registers. Port paths get no
  clock reconvergence credit against that register, which costs up to about 18 ps at WC, and the
  ports of neighbouring units are not timed together, because the block is not laid out whole.
- The equivalence checker proves each routed netlist in mode replace with its registers free and
  the macros compared at their pins. Its control rule is only a guard, so glitches are not checked.

Design
~~~~~~

- en_lzc: a block that holds more than 14 token records at once in its output stage falls back to
  copying literals after the match. Such a block gives the same bytes but may miss the cycle bound
  of REQ-LZC-017, and no test builds one.
- en_lzc's position table keeps the hold copy of its read data because a stall can hold an entry in
  s3. No test would show a missing copy there, because a stale entry only loses a match candidate
  and still gives a valid block.
- en_lzd: the parser takes a second sequence in one cycle only when that sequence cannot fail a
  check, a pass whose two copies need two rows of one macro takes two cycles, and a parser step
  over 42 bytes costs one idle cycle. All three cost rate only.
- en_get starts phase A before the end of the verify pass only when the decode side is empty (in
  practice the first object of a stream), and never for a SCRUB or a MIGRATE. While such a job
  waits for its verify result it keeps ``dec_busy`` high, so the encoder cannot borrow the
  decoder's parity bank for that time.
- en_rs keeps a singular erasure pattern out of the inverse cache, so every stripe of a job with a
  singular matrix solves again (19 cycles each), and a SINGULAR GET still reads its survivor shards
  before it completes.
- A profile write is refused (SLVERR) while any SQ entry is being fetched and checked, a PUT's
  included, because a GET's profile is known only once its record is read (REQ-HOST-021).
- en_host sweeps its queue context RAM for 64 cycles after reset. A register access in that time
  is accepted and answered after the sweep.
- en_dma keeps its per-ID tag tables (1,600 bits on the read side, 896 on the write side) and its
  drain queues (3,640 bits) in flops. The tag table head is read in the cycle its response arrives
  and every drain queue head is read each cycle, so a RAM would need a lookup stage ahead of them
  with a bypass.
- en_dma: the rule that keeps a slow client from blocking the others relies on the per-client caps
  against the 64 read slots, which must be checked again when clients are added. A failed job's
  remaining reads are served with zero beats only after the client's ID has nothing outstanding.
  ``job_start`` clears a job's counts, so a job number must not be reused while bursts of its
  previous use are outstanding, which en_host ensures today.
- en_host fetches one SQ entry per read command, at most one every 7 cycles, and writes one CQ entry
  every 5 cycles. A CQ entry already being written when a ring error arrives is still written.
- The drain bound of REQ-HOST-020 adds the worst rate of every stage of a read-path job, so it lies
  far above a real drain: top_drain_get drains in 73,101 cycles against a bound of 7,504,332, about
  100 times as long. A read-path job's term is known only from its ``gcpl``, when the job completes,
  and until then the checker counts it at its cap, which ``+drain_bytes`` brings down to the test's
  largest object. A job that never ends is therefore caught only at that cap or by the test's cycle
  watchdog. Archive headers that the block did not write are outside the bound.
- An admission that finds no free return set waits at most 360 cycles for the mover
  (REQ-TIER-038), which a_set_wait of en_tier_pool_chk asserts. No test comes near the bound: the
  longest wait for a set in the tests is 0 cycles, so the bound rests on the argument of the en_tier
  manual (Return sets).
- RING_ERROR of an SQ fetch error follows its R beat by 12 cycles plus every cycle in which the beat
  waits in en_dma's read buffer (REQ-IF-038). The wait has no fixed bound, because each cycle in
  which a landing beat of any client writes the beat's bank adds one, and R beats of other clients
  can keep landing there. In top_wrr and top_random_1 an SQ beat waited at most three cycles.
- en_stripe serves one object at a time, and each object costs the last stripe's parity drain and
  about 40 cycles, so a stream of tiny objects runs at about one object per 52 cycles. A MIGRATE's
  ``mdone`` also waits for every open write of earlier PUTs.
- The open-command counters of en_stripe's write clients are 8 bits. Staying below 255 open
  commands is asserted in the checker, not proved.
- A failed PUT can leave a complete-looking record at its record address, because the record is
  written once the shard commands are accepted. The interface document makes such a record
  undefined, and software must read a record only after an OK completion.
- A MIGRATE whose policy is no longer valid but whose tier is unchanged completes UNCHANGED,
  because the tier is compared before the admission checks.
- en_get holds two jobs, so a third record fetch waits for the completion of the older job, and
  phase B leaves a gap of about 150 to 200 cycles on ``gstr`` between objects.
- en_get_ctl.v holds the decode queues and connects its four sub-units. Its logic is about 60
  lines, but its port lists and connections bring it to about 800 lines.
- The register-file macro models return unknown data on a read of the word written in the same
  cycle. For en_tier_pool and en_dma_wr a checker saw no such read in their unit tests and seven
  top-level tests, which shows the runs, not a proof.

Archive format
~~~~~~~~~~~~~~

- en_hfd outputs the bytes it rebuilt before a failure of kind 7 to 10 and zeros after it, while
  the model predicts zeros for the whole body. The tests compare only the header, the length and
  the kind of such a block, as the archive format document requires.
- The cycle bound of en_hfd (2,000 + stored length / 4 + n / 2) comes from analysis of the worst
  rebuild rate and of one long stream draining after a failure. The worst block measured used 0.31
  of it (hfd_fuzz).
- The code construction of en_hfc stays within about 1,500 cycles by measurement and by a search
  for deep histograms (worst 1,272 cycles), not by proof.
- en_hfd rebuilds at 8.47 bytes of source form per cycle on 2:1 blocks, because one step crosses
  at most one sequence with four sequence decoders.
- A GET, MIGRATE or SCRUB that is rung while the command writing its record is in flight can read
  the record before it is written. The interface document asks software to wait for that
  command's CQ entry.
- top_migrate_shard_error fails the last line of a parity shard only, and its good MIGRATE goes to
  another pool. A data-shard write error inside the object followed by an OK MIGRATE into the same
  pool is run only by top_arc_dma, whose source object is in the archive format.

Locally repairable codes
~~~~~~~~~~~~~~~~~~~~~~~~

- The proof of the repair plan (``formal/en_get_plan``) holds for k up to 8. Data shards 8 to 15
  and survivor bits 12 to 19 are checked in simulation only, by get_plan and get_plan_stall over
  12,595 cases and by the checker's reference comparison in every test that binds it. The same
  proof for k up to 16 took about 50 s of one core against 16 s.
- A CFG write to a profile other than the job's own during the fetch window of REQ-HOST-022 is not
  timed by any top-level test, because the window is a few cycles wide. top_lrc_profile_busy writes
  CFG and COEF of the job's own profile while its degraded GET is in flight, and the unit tests of
  en_rs and en_host check the refusal and the busy vector.
- The top-level tests count the reads of decode phase A only in cases made of GETs whose erasures
  are named or found by CRC (``READ_CHECK``), because an early phase A that is sent again reads
  stripe 0 twice. The other cases check the survivor set of each GET in its CQ entry.
- An early pass whose plan of E0 has too few rows writes E0 and an empty survivor set to the slot
  and starts no phase A. The verify result overwrites both, so nothing reads them, but the slot
  holds a set that no stripe uses until then.
- get_ctl_early_fast no longer makes a verify result wait for the early pass of its own job,
  because the pass now takes 14 cycles instead of 23. get_ctl_early_wait (RS(1,3) with all but one
  shard named) makes that wait instead, for 73 cycles.
- No unit test of en_get_ctl makes a SINGULAR MIGRATE. top_lrc_singular makes one at the top
  level.

Verification
~~~~~~~~~~~~

- The en_lzd tests cannot hold a 65,535-byte literal run, which does not fit a payload of at most
  65,535 bytes (they use 65,278 literals and a cut-off 65,535-byte length), and never use the
  offsets 65,520 to 65,523 and 65,525 to 65,531.
- The top-level tests do not check the CQ fields that the interface document leaves undefined
  (clen and result of a GET with DMA_ERROR, len of INVALID, the placement of a failed MIGRATE).
- Mutant M44 is waived (``dv/mutants/waivers.txt``): it changes an admission only when a pool turns
  live within two cycles of its query, which no test times.
- The constrained-random cases are each generated three times, so that they read back only records
  that the model saw written, and the random and larger GET tests take several minutes each.
- CI run time: ``.ci/run`` on two CPUs took 55 minutes 8 seconds on the 8-core machine for
  release 1.2 (doc/verification.rst, "Measured runs"), within the aim of 75 minutes, 8 minutes
  more than release 1.1, mostly for the tests of locally repairable codes. An earlier machine
  needed 1.86 times the CPU of this one for the same state, and at that ratio the run would take
  about 102 minutes there, within the limit of 2 hours but over the aim. The largest parts are the
  top-level runs in the simulator (2,966 s of job seconds in that run; the checkers are about 34%
  to 43% of a top-level run), the proofs (920 s), the runs under Verilator (842 s) and the coverage
  builds. Long top-level runs take about three times as long under Verilator as in the simulator,
  so they stay there. The coverage run holds a list chosen from the data of one complete run, so a
  change of the RTL or the tests can leave a point that only a test off the list reaches: it then
  shows as missed, and ``make coverage COVERAGE_ALL=1`` followed by ``scripts/coverage.py
  --choose`` renews the list. A job missing from ``scripts/seconds.txt`` starts first, so a new
  long test does not end the run late, but its figure should be added once measured. The figures
  of the tests of locally repairable codes in that table are estimates from single runs.
- The proofs of block order through en_hfc and en_hfd (``formal/en_hfc``, ``formal/en_hfd``) are
  bounded, except the task of a MIGRATE that never streams, which PDR proves. Every bounded task but
  coded runs one cycle past the end of its case in the fastest run, so each shows every block of its
  case delivered in at least one run and every run up to its depth, but not the slower runs that end
  later. The coded task of en_hfc stops at depth 33, after the first words of its coded block (cycle
  29) and before the end of its case (cycle 57), because each frame past 30 cost 25 to 60 s of one
  core with plain bmc3 and the nine tasks may take 1,200 s together. The rest of the coded block,
  the archive block
  behind it and the second object of that case are checked in simulation only (a_obj_stream,
  a_obj_end and a_no_stall in en_hfc_chk). The bounded liveness property of en_hfc is checked only
  by its pass task (bound 8), because the bound of 40 of the other tasks exceeds their depth, and a
  copy whose framing never takes a word of a format bit of 0 still passed that task, so a stall does
  not reach 8 cycles within its depth of 12. In en_hfd a copy that never selects the pass words
  failed a_no_stall in the pass task. PDR did not close the pass task of the earlier set within 7
  minutes, and an inductive proof would need invariants of the window, the queues and the drain that
  are not written. Other engines on the coded task did no better within 400 s of one core: abc
  bmc3 with CaDiCaL, Satoko or Glucose, smtbmc with yices or bitwuzla, and PDR (4 of its 14
  properties closed) each stopped short, and abc's ``&bmcs``, which the proof runner cannot call,
  reached frame 40 in 549 s on a smaller coded case that ends at cycle 44. A copy whose coded
  block drops its last stream word fails a_obj_stream only at step 38, so the task at depth 33 does
  not catch it.
  en_hfc_coded is thus a bounded proof to depth 33 of its 58-cycle case. The requirements ask for a
  bounded proof with its depth stated, and the rest of the coded block is checked in simulation. The
  same fault made in the drain (its last read of a coded block not passed to the output queue) fails
  a_obj_stream of en_hfc_chk and the unit testbench's comparison with the model in hfc_basic,
  hfc_classes, hfc_limit, hfc_forms, hfc_framing, hfc_abort, hfc_migrate, hfc_behind, hfc_rate and
  hfc_reset, and a_obj_stream and then the cycle watchdog in top_arc_get and top_arc_migrate
  (doc/verification.rst, "Proofs"). hfc_archived and hfc_pass, in which en_hfc codes no block, pass.
- The proofs replace the code side and the encoder of en_hfc, and the descriptor read, the stream
  readers, the decoders and the rebuild of en_hfd, by models of their handshakes, and the buffers
  by a model that keeps one byte of each of 16 words. The cases are fixed at elaboration, so the
  proofs cover five cases of en_hfc and four of en_hfd under every timing up to their depth, not
  every block shape. Objects of a format bit of 1, and every object of en_hfd, are given in full
  words but the last. The coded form itself, the buffer port sharing and the content of a decoded
  block are not part of them. The cases were made smaller so that the bounded tasks reach their
  ends: the payloads are 1 to 4 bytes, so the bytes behind the bad header of framing went from 30
  to 2, and the rest and the cut archive block of reject from 10 and 20 bytes to 2 and 3. Only the
  abort case still holds a block of more than one word.
- The en_tier proof (``formal/en_tier``) runs with allocations of one or two buffers. With one to
  three its prove task took 340 s on a quiet machine against the 600 s limit of a proof run, and
  with one or two it takes about 136 s. Two buffers still give a set fewer, as many and more
  waiting handles than a job needs, and larger allocations are checked in simulation only, by
  en_tier_pool_chk.
- The invariants of the en_tier task cons (CONS against the read pointer, reads in flight per pool)
  have no concurrent assertion in the checkers, so in simulation CONS is checked only where
  tier_cons_late and top_cons_refill read it.
- The top-level check of the RING_ERROR latency reads the grant, bank and credit state of client 0
  in en_dma's read buffer and the ``rd_dat`` port of en_host by hierarchical name. It must follow
  those names when the RTL changes, and it is left out of the gate-level runs (``TB_NETLIST``).
- The top-level MSI check takes the CQ entries that an MSI covers as those acknowledged when the
  MSI's AW is accepted. The block counts those acknowledged when it issues the write command, so
  the check can count one or two entries acknowledged in between, and an MSI issued that much too
  early would pass it.
- 81 tests run only under Verilator (the coverage list and 23 short top-level tests), so the
  simulator no longer runs them, and the three testbenches of one test each run a second seed in the
  simulator to keep a test there. en_rs_ginv_seed2 repeats the check of all 256 inputs of a unit
  without state, so it differs from en_rs_ginv only in the simulator that runs it.
- Under Verilator a testbench process that forks sees the clock edge's updates already made, and
  writes from several processes to bits of one packed vector are lost. The testbenches copy values
  before each fork and drive each variable from one process, so the coverage runs match the
  simulator's, but a new testbench must keep to these rules or fail under ``make coverage`` only.
- Under Verilator, ``tb_top`` holds the output of the reset synchronizer high until the reset input
  has fallen, because a two-state start gives the flops behind it no reset edge. The top-level
  tests that run under Verilator therefore do not see the synchronizer's first cycles after power-up,
  which the 63 top-level tests in the simulator and the gate-level runs do. Resets in mid-test are
  the same in both.
