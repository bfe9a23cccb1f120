Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases
through it. A second review of the plan added DR-12 to DR-17, and DR-18 was found while the
interfaces were fixed. Each row gives the failing case, its severity, the fix, and the test or run
that covers it. The status column names the tests of ``make test`` and the proofs of ``make formal`` that cover
the case today.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-1
     - A degraded MIGRATE from RS(8,3) into RS(4,2) fills the decoder bank with stripe 0, borrows
       the encoder bank for stripe 1, and then en_stripe finds no bank for the new parity. Neither
       bank drains.
     - high
     - A role borrows the other bank only while the other role has no job in progress, and a
       MIGRATE keeps both roles in progress (REQ-GET-008).
     - Degraded MIGRATE of three or more stripes into another profile at top level; the
       parity-bank proof with a MIGRATE.
     - runs: top_migrate_degraded, en_rs_decode, en_rs_decode_slow; proofs en_rs (bank ownership by
       role)
   * - DR-2
     - Two single-block PUTs both carry tag 0. The second finishes first and en_merge emits it as
       the first object.
     - high
     - en_split pushes (compressor, job, tag, last) into a dispatch-order FIFO, and en_merge takes
       blocks in that order and checks job and tag.
     - en_merge unit test with the first object's block finishing late, and a 9-block object
       followed by a 1-block object; the en_merge ordering proof over two objects.
     - runs: en_merge_swap, top_dr2; proof en_merge
   * - DR-3
     - A MIGRATE waits for 11 buffers of a pool while five finished PUTs of the same queue hold 55
       of them behind it, waiting for their CQ entries.
     - high
     - A buffer is held only until its job's last write completes. An admission that store and
       free ring cannot serve completes NO_BUFFER at once.
     - en_tier unit test: NO_BUFFER on an empty ring and six PUTs to one pool; the buffer
       ownership proof.
     - runs: tier_no_buffer, tier_six_puts, top_no_buffer, top_one_pool; proof en_tier
   * - DR-4
     - Software reloads a profile between two degraded GETs, and the second rebuilds with a stale
       cached inverse. A reload during a PUT mixes two matrices in one object.
     - high
     - The inverse cache is keyed by profile, erasure set and survivor set and flushed on a write
       to the profile. A coefficient write to a profile in use is refused with SLVERR. Rebuilt
       shards are checked against the record's CRC32C.
     - en_rs unit test: coefficient write refused while busy. Reload between degraded GETs and a
       corrupt-parity MIGRATE need en_get.
     - runs: en_rs_encode, en_rs_decode (reload between two rebuilds), top_get_reload,
       top_migrate_corrupt, top_profile_busy; top_get_profile_busy is a known issue (a write between
       a GET's fetch and its intake is accepted)
   * - DR-5
     - The first CQ write of a queue with six jobs in flight fails. The queue stops, and the other
       five jobs never free their slots or buffers.
     - high
     - On a ring error the queue stops fetching, its jobs run to their end, their CQ writes are
       dropped and their slots freed. Ring and MSI accesses carry no job tag.
     - en_host unit test: CQ write SLVERR with jobs in flight beside another queue, SQ fetch
       DECERR, MSI DECERR.
     - runs: en_host_ring_error, en_host_msi, top_err_cq, top_err_sq
   * - DR-6
     - A decompressor that drains a block only after decoding all of it gives 21.3 bytes per
       cycle for two engines, below 24.
     - high
     - The oldest block drains as it is produced, the other engine's output waits in its history
       (REQ-LZD-004).
     - make perf, degraded GET.
     - runs: lzd_rate, lzd_hold, get_out_clean; make perf (top_perf_get) misses its target, 23.72
       bytes per cycle (known issues)
   * - DR-7
     - A 1 MiB object at 2:1 ends 128 bytes into a fifth stripe, and a fully padded stripe adds
       176 KiB of writes.
     - medium
     - Units past the object's end are not written or read, and the last unit is padded to 64
       bytes only (the layout of DR-18).
     - en_stripe unit test and top-level PUT: objects ending on a stripe boundary, one byte past it
       and 64 * k + 1 bytes past it.
     - runs: en_stripe_layout, top_stripe_edges
   * - DR-8
     - The next GET's first phase A waits for the current GET's last phase B, about 4,096 idle
       cycles per object.
     - medium
     - The next job's verify pass runs during the current decode, and its first phase A uses the
       free bank.
     - make perf, 16 back-to-back degraded GETs.
     - runs: get_ctl_perf (overlap checked); make perf (top_perf_get) misses its target (known
       issues)
   * - DR-9
     - At one sequence per cycle a decompressor gives 10 to 11 bytes per cycle on 2:1 data, and
       two give about 21.
     - high
     - Each en_lzd decodes up to two sequences per cycle (REQ-LZD-001).
     - make perf, per-engine rate, and a unit test with runs of minimum-length sequences.
     - runs: lzd_pairs (1.33 sequences per cycle), lzd_rate (15.21 bytes per cycle per engine)
   * - DR-10
     - A table entry of block 0 is hit in block 4, whose bytes at that position differ, and the
       match decodes wrong.
     - high
     - A 4,096-bit valid vector per compressor, cleared in one cycle at block start.
     - en_lzc unit test: consecutive blocks on one engine repeating strings of the first at other
       positions, decoded by the lz4 library and compared with the model.
     - runs: lzc_dr10, lzc_rate
   * - DR-11
     - A long match at offset 288 makes every read of a row period touch the macro of the pending
       write, and the engine stalls one window in five.
     - medium
     - A history write buffer of three rows with forwarding.
     - en_lzc unit test: records repeating every 288 bytes, cycles per block measured.
     - runs: lzc_dr11 (no stall, 8,255 cycles per 64 KiB block), lzc_rate
   * - DR-12
     - A block of 64 keyed records followed by the list of their keys makes every window match a
       different record. All three write buffer rows fill, and the next row has no place.
     - high
     - The window pipeline stalls while no buffer row is free, and the blocked write has priority
       in that cycle.
     - en_lzc unit test with the key-list block, every output decoded and compared.
     - runs: lzc_keylist (2 stall cycles per block), lzc_macro and lzc_key8 (two pending rows on
       one macro, found later by reading the design), with a shadow history in the checker
   * - DR-13
     - An incompressible 1.5 MiB object in RS(8,3) fits its buffers, but MIGRATE into RS(4,2)
       writes 131,000 bytes past the end of every new buffer.
     - high
     - MIGRATE checks clen with its last-stripe rounding against k' buffers of the new pool before
       allocating, and completes TOO_LARGE otherwise (REQ-GET-022).
     - Top-level MIGRATE into a pool too small; in the test plan.
     - runs: tier_mig_too_large, top_migrate_too_large
   * - DR-14
     - A MIGRATE's record write succeeds before a shard write fails. The record then names the
       returned buffers, and the object is lost.
     - high
     - The new record goes to the aux address, only after every shard write is OKAY and every
       rebuilt CRC matches. The named record is never written (REQ-GET-023).
     - Top-level MIGRATE with a shard write SLVERR; in the test plan.
     - runs: en_stripe_migrate, en_stripe_migrate_slow, top_migrate_shard_error
   * - DR-15
     - Four unrecoverable MIGRATEs into RS(12,4) each keep 16 new buffers, and the pool hangs.
     - high
     - The verify pass runs before allocation, and every unsuccessful end after allocation returns
       the new buffers (REQ-GET-021, REQ-GET-024).
     - Top-level MIGRATE with m + 1 failing shards, then PUTs to the new pool; in the test plan.
     - runs: tier_migrate, tier_mig_arb, top_migrate_unrecover
   * - DR-16
     - Incompressible RS(12,4) data sends data and parity through one 32-byte path, which limits
       input to 24 bytes per cycle. Raw blocks held in history limit four engines to 25.6.
     - high
     - Parity has its own CRC and its own write client beside the data path. A raw block no longer
       holds its compressor while en_merge copies it out (CR-2).
     - An incompressible RS(12,4) throughput run; in the test plan.
     - runs: make perf (top_perf_raw, 26.79 input bytes per cycle on incompressible RS(12,4)), lzc_rawnext
   * - DR-17
     - Three RS(16,4) PUTs hold 60 of a pool's 64 buffers, refill stops, and the fourth PUT waits on
       a ring read. One compressor is always idle.
     - high
     - Refill is limited by stored buffers plus refill reads in flight. Failed jobs return buffers
       to a separate return store of 320 entries (REQ-CALL-022, REQ-CALL-023).
     - en_tier unit test: back-to-back RS(16,4) admissions without ring waits.
     - runs: tier_rs16
   * - DR-18
     - With the last stripe cut to r / k bytes per unit, en_stripe must know clen before it places
       byte 64 of the last stripe. A 16 MiB object of zeros into RS(16,4) with 16 KiB units
       compresses to about 70 KB, so stripe 0 is the last stripe, and clen is known only after all
       256 blocks are compressed. en_stripe would need a 256 KiB buffer, or it deadlocks with every
       compressor holding a finished block.
     - high
     - Every stripe keeps the full-stripe placement of bytes. Units past the object's end are
       neither written nor read and count as zero, the unit holding the last byte is padded to 64
       bytes, and parity units are as long as data unit 0 of the stripe. Every byte is placed as it
       arrives. The last stripe's parity can grow by up to m * U compared with the plan.
     - en_stripe unit test of the layout for objects ending inside unit 0 and inside later units.
     - runs: en_stripe_layout, top_stripe_edges

Review of the PUT path RTL
--------------------------

A reading of the PUT path RTL, its known issues and a clean CI run found the faults below. Each was
fixed at its cause with a test that fails on the old design, except where the status says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - CR-1
     - en_lzc encodes one sequence per cycle, so random bytes over an 8-letter alphabet run at 6.8
       input bytes per cycle.
     - medium
     - The encoder takes both sequences of a window in one cycle, and literal reads are queued ahead
       of the encoder so they never wait on the window read.
     - lzc_rate: cycles per block of every corpus part, the 2:1 generator, the 8-letter, key-list,
       offset-288 and DR-10 blocks, bound 8,256 plus stated stall cycles.
     - runs: lzc_rate; lzc_tail (a block ending in a long literal run) is a known issue
   * - CR-2
     - A raw block holds its compressor until en_merge has copied it, so incompressible data runs
       at about 25.6 input bytes per cycle, below the 26.04 of a 100 Gb/s link.
     - high
     - The next block starts while the raw copy drains, and its history writes wait until the raw
       copy has read past them. The raw copy has its own history read.
     - make perf (top_perf_raw: 16 x 1 MiB of random data, RS(12,4), 16 KiB unit, at least 26.04),
       lzc_rawnext.
     - runs: top_perf_raw (26.79), lzc_rawnext
   * - CR-3
     - PUT reaches about 11 read bursts in flight, because each source stream holds 32 beats of
       credit, and throughput falls to about 15 bytes per cycle at a 400-cycle latency.
     - high
     - A 64-slot read buffer in macros, one slot per burst tag, with a per-client cap, so issue
       waits on free slots. Beats drain to each client by its credits.
     - en_dma_slots; top_disable_inflight counts 64 reads in flight at the disable; top_latency_400
       and top_latency_1000.
     - runs: en_dma_slots, top_disable_inflight, top_latency_400 (29.94); top_latency_1000 (27.94)
       is a known issue
   * - CR-4
     - top_disable_inflight used 16 KiB objects because a fixed drain bound of 20,000 cycles fired
       on larger objects.
     - medium
     - The bound is a function of the jobs in flight, their lengths and the memory latency
       (REQ-HOST-020), checked in that form by the host checker.
     - top_disable_inflight with 1 MiB objects at a 400-cycle latency.
     - runs: top_disable_inflight
   * - CR-5
     - Under Verilator two top-level tests stopped at the first edge: en_tier's return store was
       written during reset from state that the reset had not yet cleared.
     - medium
     - en_tier's RAM enables are gated by the reset level.
     - make coverage on top_no_buffer and top_perf, which failed on the old design.
     - runs: make coverage on those two tests
   * - CR-6
     - The position table reads and writes one entry in a cycle and relies on the register file
       returning the old word, which the platform's library does not state.
     - high
     - The register-file models return unknown data on such a read. The table writes an insert one
       cycle after its lookup, with a forward to a later lookup of the same entry.
     - The en_lzc tests under the new models (lzc_corpus and lzc_short failed on the old table).
     - runs: lzc_*
   * - CR-7
     - The known-issue list said an admission could stall while every return set waits for a full
       store, against REQ-TIER-038.
     - medium
     - The entry predated the take-over of waiting sets and was removed. REQ-TIER-038 now bounds
       the wait for a set (PR-1).
     - tier_setstall: 16 aborts leave every set with returns, which all reach the store, an
       admission to another pool is served, and admissions that find no free set take over the set
       their job has just left. It reads signals added with the take-over, so it was not run on
       the design before it.
     - runs: tier_setstall, with the expectations of PR-1
   * - CR-8
     - en_fifo's three-entry output buffer drew a synthesis warning for an index past its end, and
       en_dma's read and write paths repeated one one-hot select.
     - low
     - The buffer uses explicit case selects, and a shared en_onehot_mux serves both paths.
     - make elab (the old en_fifo gave the warning), common_onehot_mux.
     - runs: make elab, common_onehot_mux

Review of the read path RTL
---------------------------

A reading of the read path RTL, its known issues and a clean CI run found the faults below. Each
was fixed at its cause with a test or run that fails on the old design, except where the status
says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - RR-1
     - Sixteen back-to-back degraded GETs of 1 MiB run at 23.72 output bytes per cycle, below the
       24 of REQ-GET-006. The oldest block's drain loses the single-port history macros to row
       writes and copy reads, so about 34 KB of each block drains after its decode, and an engine
       waits for its decoded block to drain before it takes the next. The first object spends
       about 10,000 cycles in its verify pass and 4,700 in stripe 0 of phase A, one after the
       other.
     - high
     - The drain goes ahead of pending row writes. An engine starts its next block once the
       current one is decoded and its drain is moving, and writes a row only behind the older
       block's drain (REQ-LZD-022). Phase A sends stripe 0 on the named erasures while the verify
       pass runs, sends it again when the verify pass adds a failed shard, and no destination
       byte is written before the verify pass ends (REQ-GET-056, REQ-GET-057).
     - make perf (top_perf_get, with counters of where the engine cycles go), get_ctl_early,
       get_ctl_early_slow.
     - runs: top_perf_get (28.20 bytes per cycle over the run, first output at cycle 12,878),
       get_ctl_early, get_ctl_early_slow
   * - RR-2
     - The synthesis with the units kept apart misses 2,083 ps by 84 ps on en_lzd's parser cone
       (``pr_pos`` to the literal run FIFO) and en_lzc's encoder path (``enc_parts`` to
       ``enc_bytes``, two 17-bit sums and a compare in series).
     - high
     - en_lzd parses from a registered 22-byte window loaded from a 64-byte view of the input ring,
       with registered lengths and ready. en_lzc compares the bytes so far a cycle late, compares
       length bytes against constants and adds a slice after its piece FIFO. The next worst paths
       of en_lzc, en_merge, en_split, en_dma, en_tier, en_host, en_rs and en_stripe were cut the
       same way.
     - make synth, and the layout of each unit (make pnr).
     - see the verification document for the synthesis and layout figures
   * - RR-3
     - A coefficient write in the roughly 130 cycles between a GET's SQ fetch and its intake by
       en_get is accepted, against REQ-IF-060.
     - medium
     - en_host holds every profile busy from the commit of any SQ fetch until the entry has left
       its read-path queue, failed its checks or been admitted (REQ-HOST-021).
     - top_get_profile_busy, which failed on the old design.
     - runs: top_get_profile_busy
   * - RR-4
     - A 64 KiB block ending in a long literal run followed by a match takes 10,122 cycles against
       the 8,256-cycle bound of REQ-LZC-017, because the token ahead of the literals holds the
       match length.
     - medium
     - The literals of a run that could not otherwise be copied in time are streamed ahead of
       their sequence, and the output stage restores LZ4 order from a record of the token's
       position.
     - lzc_tail, lzc_tailmix (two streamed runs, a streamed final run and a raw block that
       streams, with output backpressure), lzc_rate.
     - runs: lzc_tail (8,228 cycles), lzc_tailmix, lzc_rate, top_perf (30.98)
   * - RR-5
     - A profile whose coefficients are not a Cauchy matrix gives a singular rebuild matrix. It is
       kept out of the inverse cache, but its rows are written as if good and only the rebuilt
       shard CRC catches them. The inverter is unrolled over four pivot steps with 128 multipliers
       although it solves at most one matrix per cache miss.
     - high
     - en_rs reports a singular matrix with each setup result. A GET completes SINGULAR and writes
       nothing to the destination, and a MIGRATE completes SINGULAR with no new record and its new
       buffers returned. The inverter applies one pivot step of three cycles to each column in
       turn, with 32 shared multipliers, and solves in 12 cycles.
     - en_rs_decode (a non-Cauchy profile checked against galois), top_get_singular.
     - runs: en_rs_*, top_get_singular, proofs en_rs
   * - RR-6
     - en_get_out_list is a second scatter-gather walker beside en_dma_sgl, and its 8 credits keep
       the write rate only for destination entries of 128 bytes or more.
     - medium
     - en_dma's walker has a port for source lists and one for destination lists, each a read
       client of its own with 64 credits and a 64-beat store. en_get_out_list is removed.
     - en_dma_sgl_contend, en_dma_sgl_hold, en_dma_sgl_small16, en_dma_sgl_small1.
     - runs: the four tests (one segment per cycle on each port), get_out_*, top_sgl, top_err_list
   * - RR-7
     - en_host holds about 18 kbit of per-queue configuration in flops, one array per field, each
       just under the RAM wrapper's threshold.
     - low
     - The SQ and CQ bases, MSI address and data and the coalescing time sit in a context RAM
       (en_host_ctx), read on a fetch, a completion or a register access. en_dma's list store,
       beat error flags and read residue moved behind the wrappers too.
     - en_host unit tests, the ring and MSI top-level tests, the en_host proof; synthesis
       register counts in the verification document.
     - runs: en_host_*, top_wrr, top_msi, top_msi_calls, top_ring_wrap, top_err_cq, top_err_sq
   * - RR-8
     - en_get_ctl.v holds about 880 lines of logic, and en_tier_pool.v about 650.
     - low
     - en_get_ctl is split into the slot table, the record stage, the verify result stage and
       the completion. en_tier_pool's registers and counts moved to en_tier_pool_regs.
     - The en_get and en_tier unit tests with unchanged cycle counts.
     - runs: get_ctl_*, tier_*
   * - RR-9
     - The testbench's memory check skipped a line it could not parse and passed on an empty
       expectation file. A garbled CQ queue field (``cq x0``) and a garbled en_get completion line
       still printed TEST PASSED, because the simulator's hex and decimal reads take x, z, ? and _
       as digits.
     - medium
     - Each expectation file ends in a count line. Every reader of the testbenches and the Python
       post checks fails the test on a missing count, a wrong count, an empty expectation, a line
       that does not parse, or one that holds x, z, ? or _.
     - Seventeen runs on corrupted copies of the expectation files (eight top-level, nine unit),
       each of which must fail.
     - runs: the seventeen corrupted runs failed with the expected message (not part of
       ``make test``)
   * - RR-10
     - The random tests read back records of failed PUTs and refused MIGRATEs, so about one
       completion in six was INVALID. top_random_reset assumed, without a check, that every call
       kind was in flight at the reset. No test set the erase mask of a MIGRATE.
     - medium
     - Each random case is built three times and reads back the records that the model saw
       written, with a record that was never written one time in eight. The case fails when one
       completion in twenty or more is INVALID. top_random_reset counts the SQ entries fetched and
       completed per queue and checks that each queue has work in flight at the reset. The random
       tests and top_migrate_degraded name erasures of a MIGRATE, also on shards that fail their
       CRC.
     - top_random_1, top_random_2, top_random_3, top_random_reset, top_migrate_degraded.
     - runs: the five tests (2, 2 and 0 INVALID of 67, 74 and 68 completions)
   * - RR-11
     - Early phase A and the SINGULAR status were built apart and then joined. A setup result was
       credited to the job that phase A was walking when the command was taken, which can already
       be the next job, and the result of an early stripe that was later sent again counted, so a
       job could complete SINGULAR on its named erasures alone or wait for its ``gjob`` forever.
     - high
     - Each rebuild command carries its slot and an early bit to en_rs and back. The result of an
       early stripe is held until the verify pass ends, counted only when the final erasure set
       equals the named set, and dropped when stripe 0 is sent again or the job ends without a
       decode (REQ-GET-058).
     - get_ctl_singular, get_ctl_singular_late (both failed on the joined design before the fix).
     - runs: get_ctl_singular, get_ctl_singular_late, top_get_singular
   * - RR-12
     - The parser window of en_lzd is loaded from its 64-byte view by the cycle's step. A step
       past 42 bytes, whose window is then marked empty, read past the end of the view, which
       synthesis warns gives an undefined value in simulation.
     - low
     - The view is padded with zeros for that read.
     - make synth (no warning on the read), lzd_* tests.
     - runs: lzd_*, make synth (no warning on the read)

Closure of coverage and layout
------------------------------

Running every test under Verilator for coverage, the unit tests written to reach the lines no test
reached, and the layout of every unit found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - CL-1
     - A GET starts phase A early on its named erasures, and its verify pass ends while phase A
       still waits for a parity bank that en_rs has lent to the encoder. Phase A took the job's
       erasure and survivor sets from the slot table in every cycle of that wait, so it read the
       survivor set that the verify result had cleared, walked an empty set forever and stopped
       the read path.
     - high
     - Phase A takes the job's sets in the first cycle of its bank wait only.
     - get_ctl_early_tiny (stopped at 22 of 32 completions on the old design).
     - runs: get_ctl_*, the read path's top-level tests, make pnr and make eqcheck of en_get
   * - CL-2
     - 29 unit tests of en_dma, en_host, en_get, en_rs, en_tier and the CRC failed under
       Verilator only, so ``make coverage`` had no data of them. Forked drivers wrote bits of one
       packed vector, which Verilator does not merge, forked branches read outputs that had moved
       on, resets started low with no falling edge, and flags and inputs started undriven.
       en_host_reads also left ARVALID high after its last read on about half of the seeds.
     - medium
     - Testbench fixes only: one driver per variable, copies taken before each fork, a falling
       reset edge at time 0, inputs driven from time 0, and the read burst ended cleanly.
     - Every unit test under ``make coverage`` and in the simulator.
     - runs: make coverage, make test
   * - CL-3
     - In the second layout attempt en_dma missed hold at BC by 4.1 ps (a register into a read
       buffer macro) and en_tier by 0.02 ps (an output port). The ports were timed
       against a fixed virtual clock latency of 150 ps, longer than the real tree at BC, and the
       last hold repair ran on global route estimates that overstate the wires into the macro pins
       by up to 121 ps.
     - high
     - Ports timed against the clock at one of the unit's registers; a third hold repair on the
       global routes with 50 ps more at the macro clock pins; en_rs repairs hold to 40 ps.
     - make pnr and make pnr-report of all ten units.
     - runs: every unit passes at WC and BC
   * - CL-4
     - The gate-level run did not compile, because the testbench's read path probes name signals
       inside en_get that the synthesized netlist does not keep.
     - medium
     - The probes are left out when ``TB_NETLIST`` is defined, which ``make gate`` does.
     - make gate, top_gate_put_get and top_perf_get at RTL.
     - runs: make gate

Review of the archive format
----------------------------

The plan's section on the archive format was reviewed in the same way before its units were built
(AR-1, AR-2). AR-3 to AR-5 were found while the format's model, interfaces and unit tests were
written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - AR-1
     - MIGRATE of an RS(4,2) object into an archive tier with 3 shards failing their CRC. If the
       plan were queued at en_hfc at admission, the verify pass would end UNRECOVERABLE with no
       stream, and every later PUT and MIGRATE would queue behind that plan until the job slots
       fill. An SLVERR in the verify pass gives the same.
     - high
     - A MIGRATE plan exists only after ``madm``, which en_get sends after a verify pass with at
       most m erasures and no DMA error, and after an OK ``mres`` the object always streams to
       its end (REQ-GET-053, REQ-GET-054). en_hfc takes plans in plan order and switches source
       only at object boundaries (REQ-HFC-001).
     - At top level a MIGRATE into an archive tier with m + 1 CRC failures followed by PUTs, and an
       SLVERR in a MIGRATE's verify pass followed by PUTs, each within the drain bound.
     - runs: top_arc_drain
   * - AR-2
     - 2:1 blocks of 32,776 B of source form encode in 4,097 cycles at 8 B/cycle. With one
       output buffer the next block waits for the drain of about 26 KiB, so a block takes 4,917
       cycles and a PUT runs at 13.3 input B/cycle, below 14. With the fill at 8 B/cycle the
       code construction is exposed on every block as well.
     - medium
     - Two output buffers, so a block drains while the next is encoded; fill and classification at
       16 B/cycle; code construction of both classes side by side within about 1,500 cycles; the
       budget measured in the model first.
     - make perf (top_perf_arc), the en_hfc rate test with per-stage counts, the model's budget.
     - runs: top_perf_arc, hfc_rate, hfc_code_rate, ``python3 dv/model/arc_budget.py``
   * - AR-3
     - MIGRATE of an archive object into an LZ4 tier. Admission checked the stored clen against
       the new buffers, but decoding lengthens the object up to len + 8 per block, so the new
       shards could run past their buffers.
     - high
     - A MIGRATE whose record holds the archive format is admitted with the worst-case size W of a
       PUT (REQ-ARC-073).
     - Model self-test of the admission; MIGRATE from an archive tier to an LZ4 tier at top level.
     - runs: arc_migrate_worst_case (model), top_arc_migrate
   * - AR-4
     - A stream of length 0 whose symbol count is not 0, or a stream with bytes and no symbols. A
       symbol decoder cannot tell a stream that has not started from one that never will, so it
       would wait for words that never come, or the stream reader would stall.
     - high
     - en_hfd finds both from the descriptor, releases the block's tables without decoding and
       outputs the header and n bytes marked bad with kind 7 or 8.
     - en_hfd rejection tests of every kind and random payloads under a valid header, each
       within the cycle bound.
     - runs: hfd_reject, hfd_fuzz
   * - AR-5
     - An encoder of 8 source bytes per cycle gave 7.93 bytes per cycle on 2:1 blocks, because
       every block adds pipeline and table cycles to an encode that runs exactly at the budget.
     - medium
     - The encoder takes steps of 16 source bytes, with up to two codes for each literal stream and
       four for each sequence stream in one cycle.
     - en_hfc rate test on 2:1 blocks, at least 8 bytes of source form per cycle.
     - runs: hfc_rate (10.55 bytes per cycle)

Review of locally repairable codes
----------------------------------

The plan's section on locally repairable codes was reviewed in the same way before its units were
built. The model self-test
(``make test-selftest``) later confirmed the figures of LR-3 and LR-4 over all 2,516 patterns of
one to four erasures, and showed that the 588 zero first pivots of LR-3 count the rows in the order
the plan chooses them. en_rs orders the chosen rows by index, and in that order 374 of the 2,236
rebuilt patterns have a zero first pivot and 890 meet a zero pivot in some column. Every fix below
is built, and each test named runs in ``make test`` or ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - LR-1
     - A GET of an LRC(12,2,2) object with E = {0, 1} under a profile whose l no longer matched its
       rows would take rows 0 and 1 by index, giving [[1, 1], [0, 0]] and SINGULAR where the
       global rows solve it.
     - high
     - Step 2 takes only rows whose support holds a shard left over, global rows first, then
       local rows (REQ-IF-064). A CFG write to a profile in use is refused, so l cannot change
       under a job (REQ-IF-062, REQ-HOST-022).
     - Unit plan cases in which a global row's support misses the leftover shard (the rows of
       LRC(12,2,2) with l = 0 and l = 1). A CFG write that changes l of a profile in use returns
       SLVERR and changes nothing.
     - model: lrc_plan_cases (rows {0, 2} and {2, 3}); runs: get_plan, get_plan_stall,
       top_lrc_profile_busy; proof: en_get_plan_prove (a_solve_useful, a_solve_order)
   * - LR-2
     - Profile 2 held RS(16,4) with non-zero coefficients in columns 12 to 15 and is rewritten as
       LRC(12,2,2) with columns 0 to 11 only. A kept support copy would still hold shards 12 to 15.
     - high
     - Supports are decoded from the coefficient registers, which reset to zero, and masked to
       shards below k, with no separate copy (REQ-IF-063, REQ-RS-016).
     - Rewrite a profile from RS(16,4) to LRC(12,2,2) leaving columns 12 to 15 as they were, then a
       degraded GET with E = {3} completes OK with the 6-unit survivor set.
     - model: lrc_plan_cases; runs: get_plan (the rewritten profile), en_rs_decode_lrc, en_rs_encode
       and en_rs_encode_long (the supports), top_lrc_rewrite
   * - LR-3
     - E = {0, 1, 6} picks row 1 for shard 6 and rows 2 and 3 for shards 0 and 1. In chosen order
       the first row is [0, 0, 1], so the first pivot is zero while the system is invertible. 588
       of the 2,236 recoverable patterns of at most four erasures hit a zero first pivot in that
       order, and 374 in the index order of en_rs.
     - high
     - The inverter's pivot search with row exchange and its singular flag are relied on for LRC
       profiles (REQ-RS-046).
     - en_rs unit cases whose first pivot is zero (E = {0, 1, 6}) and a singular LRC system
       ({0, 1, 6, 7}), each checked against galois.
     - model: lrc_plan_against_galois (588, 374 and 890 confirmed); runs: en_rs_decode_lrc (every
       pattern of the profile, the 13 singular ones included), en_rs_decode_swap (zero pivots in
       columns 1 and 2)
   * - LR-4
     - With local rows of ones and Cauchy global rows, no three-erasure pattern of LRC(12,2,2) is
       singular, and whether a four-erasure pattern is depends on the Cauchy points (13 of 1,820
       with x = 12, 13 and y = 0 to 11, for example {0, 1, 6, 7}).
     - medium
     - The test data document fixes the test profiles' coefficients and names {0, 1, 6, 7} as the
       SINGULAR case, which the model finds singular for them. The unit-level count is every
       pattern of one to four erasures (2,516).
     - Model self-test of every pattern against galois; top-level SINGULAR GET and MIGRATE with
       {0, 1, 6, 7}; the plan unit over all 2,516 patterns.
     - model: lrc_plan_against_galois (2,236 rebuilt, 252 UNRECOVERABLE, 13 SINGULAR, none of
       three erasures); runs: get_plan (the plans of all 2,516 patterns), top_lrc_singular

Review of the ports of release 1.2
----------------------------------

A reading of the ports of release 1.2 found the faults below. Each was fixed at its cause with a
test that fails on the old design.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 26 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - PR-1
     - Sixteen RS(6,2) PUTs to pool 8 fail on their record writes while the store of pool 8
       refills to 64 behind them. Their 128 returned buffers wait in all 16 return sets for a store
       with no room, and three PUTs to pool 0, which holds 30 buffers, complete NO_BUFFER.
     - high
     - Each pool's window of the store holds 384 handles (PREFETCH + SETS * SLOTS), so every
       waiting return has room, while refill still reads ahead only to 64. The pool store grows to
       6,144 x 64 bits in 48 macros, and both STATUS counts saturate at 127. An admission that
       finds no free set waits for the mover, at most 360 cycles, or takes over a waiting set of
       its own pool, and never completes NO_BUFFER for want of a set (REQ-TIER-038).
     - top_pool_return_sets (the three PUTs to pool 0 completed NO_BUFFER on the old design),
       tier_abort_flood. tier_abort and tier_setstall keep their stimulus and expect the returns
       in the store and the admission served.
     - runs: top_pool_return_sets, tier_abort_flood, tier_abort, tier_setstall; proof en_tier
   * - PR-2
     - One pool of four SQ read credits serves both admission queues. A PUT on queue 1 behind six
       GETs on queue 0, whose shard reads answer 15,000 cycles late, completes 47,398 cycles after
       its doorbell. An SQ fetch SLVERR of queue 1 while fifteen PUTs hold job slots sets
       RING_ERROR 14,361 cycles after the error beat, and queue 1 is fetched seven times
       meanwhile.
     - high
     - Every SQ beat is written as it lands into an entry store of one entry per job slot, and the
       two admission queues hold slot numbers, 16 deep, so neither can fill. The credit of a beat
       returns in the next cycle, and the PUT and read-path streams share only the job slots
       (REQ-HOST-023). An error beat sets RING_ERROR 12 cycles after its R beat plus its wait in
       the read buffer (REQ-HOST-024, REQ-IF-038).
     - top_sq_streams (a PUT beside six GETs and a GET beside eight PUTs), top_sq_error_credit,
       en_host_streams, en_host_fetch_error.
     - runs: top_sq_streams, top_sq_error_credit, top_err_sq, en_host_streams,
       en_host_fetch_error
   * - PR-3
     - CONS advances when a refill read is issued. With reads answered 200 to 600 cycles late,
       CONS of a ring of 8 reads 7 before the read of entries 0 to 6 has returned. Software writes
       new handles into entries 7 and 0 to 5, the read returns them in place of the first ones,
       entries 0 to 5 are read again after PROD wraps, and one buffer goes to two PUTs.
     - high
     - A read pointer moves at the reservation and gives the read address, and CONS advances by a
       read's entry count when its beat arrives (REQ-TIER-061). SIZE, RING_LO and RING_HI writes
       are refused while refill reads of the pool are in flight (REQ-TIER-062).
     - top_cons_refill, tier_cons_late; the en_tier proof task cons.
     - runs: top_cons_refill, tier_cons_late; proof en_tier (cons)
   * - PR-4
     - SQ_HEAD advances at the fetch commit. On a ring of four entries whose SQ reads answer 200
       to 500 cycles late, SQ_HEAD reads 3 with none of three reads answered. Software writes
       commands 4, 5 and 6 into SQ 3, 0 and 1, the CQ entries of SQ 0 and 1 carry cmd_id 5 and 6,
       and commands 1 and 2 never run.
     - high
     - A fetch pointer per queue moves at the commit and gives the fetch address. SQ_HEAD takes
       the next index when the entry's beat lands (REQ-HOST-025), and the ring registers are
       refused while a fetch of the queue is in flight (REQ-HOST-026).
     - top_sq_head_reuse, en_host_sq_head (SQ_HEAD read with fetches outstanding, SIZE and SQ_LO
       refused during a fetch).
     - runs: top_sq_head_reuse, en_host_sq_head
   * - PR-5
     - REQ-HOST-020 gave a GET, SCRUB or MIGRATE only latency terms. Fifteen GETs of 90 to 120 KB
       objects on queues 1 to 3 keep a GET of queue 0 behind them in en_get, and a legal drain of
       queue 0 takes 73,176 cycles against a bound of 16,000, so en_host_chk stops the test.
     - medium
     - Each job in flight adds a term of its own. A read-path job's term grows with the clen and
       len of its ``gcpl`` by the stated rates of the read-path units, and every admitted job adds
       one for its list entries (en_host specification, "Drain bound"). en_host_chk learns a
       read-path term at ``gcpl`` and counts a term not yet known at its cap.
     - top_drain_get; en_host_drain with GETs, a SCRUB and a MIGRATE on the drained queues.
     - runs: top_drain_get, en_host_drain, top_disable_inflight
   * - PR-6
     - A CQ write error set RING_ERROR two cycles after ``wr_done``, and the fetch saw it only
       then. With ``wr_done`` five, six and seven cycles after a commit of the queue, the next
       read command of the queue was presented two, one and zero cycles after RING_ERROR was set.
     - medium
     - en_host_cpl names the queue of a failed CQ write to the fetch in the cycle of ``wr_done``,
       and the commit stage refuses the queue from the next cycle. RING_ERROR is set three cycles
       after ``wr_done``, five after the B response, and the slot of the failed entry is freed in
       that cycle (REQ-HOST-027, REQ-IF-038).
     - en_host_cq_error (16 queues, ``wr_done`` one to eight cycles after a commit),
       en_host_cpl_ring_error (RING_ERROR and the free slot exactly three cycles after
       ``wr_done``), top_err_cq.
     - runs: en_host_cq_error, en_host_cpl_ring_error, top_err_cq
