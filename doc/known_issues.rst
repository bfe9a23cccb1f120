Known issues
============

This list holds every feature that is not built yet, every test that fails, every missed target
and every weakness found by a test, a proof or by reading the design. Work may land with these
entries. A release has none of the first three kinds and no known data corruption or hang.

Features not built
------------------

Every call of the interface document is built. The layout (``make pnr``), the equivalence check of
the netlists and the gate-level run of one top-level test have not been run. Line and branch
coverage has not been measured on the current design (``make coverage``), so the 90% target is
not shown for the read path. ``make synth`` has been run (see the verification document).

Failing tests
-------------

These tests run in ``make test`` and are marked ``known=`` in their lists, so they do not fail it.

- top_perf_get: degraded GET throughput is 23.72 output bytes per cycle over the run, below the
  24 of REQ-GET-006 (see Missed targets).
- top_get_profile_busy: en_host counts a GET as a job from its SQ fetch, but its profile is known
  only once en_get has read the record. A coefficient write in the roughly 130 cycles between the
  fetch and the request reaching en_get is accepted instead of refused (REQ-IF-060). The GET then
  sees the new profile and completes INVALID (other k or m) or DATA_CORRUPT through the rebuilt
  shard CRCs, so no wrong data is returned.
- top_latency_1000: PUT throughput at a memory latency of 1,000 cycles is 27.94 input bytes per
  cycle. The customer's figure of 28 is set at the testbench latency of 120 cycles, where
  top_perf gives 30.99. At 1,000 cycles each compressor appears to wait one memory latency at the
  start of every block, because en_split issues a block's reads only once a compressor is free.
- lzc_tail: a 64 KiB block whose random bytes end in a long literal run followed by a match takes
  up to L/32 cycles more than the 8,256-cycle bound (10,122 cycles for 60,000 random bytes and
  zeros, REQ-LZC-017). The token ahead of the literals holds the match length, so the literals
  are copied only once the match ends.

Missed targets
--------------

- Degraded GET throughput (REQ-GET-006): 23.72 output bytes per cycle against 24 (top_perf_get).
  After the first completion the run gives 24.30. The first GET costs about 17,000 cycles more,
  for its verify pass and its first phase A, which the rule that the verify pass ends before any
  destination write makes serial. In steady state both decompressors hold a block 97.5% of the
  time and give 12.2 output bytes per such cycle, below their unit rate of 15.2. The parts of that
  difference have not been measured apart. The likely one is that an engine whose block finished
  while the other engine's block was the oldest waits for its own block to drain before it starts
  the next one (REQ-LZD-004).

Weaknesses
----------

- Clock: the full-size synthesis meets 2,083 ps only when the design is built flat (69 ps to
  spare). With the units kept apart (``make synth``) it is missed by 84 ps on en_lzd's parser cone
  (``pr_pos`` to the literal run FIFO), on en_lzc's encoder path from ``enc_parts`` to
  ``enc_bytes`` (two 17-bit sums and a compare in series, 49 ps in an earlier run) and by 21 ps on
  the reset release into the fourth en_lzc. Both units meet the clock when synthesized alone.
  Their cones have not been cut into more stages.
- en_rs: a singular matrix is kept out of the inverse cache but not reported, so its rebuilt data
  is wrong and only en_get's CRC check of rebuilt shards catches it. The inverter is fully
  unrolled (128 multipliers) although it solves at most one matrix per stripe.
- en_lzc's position table keeps the hold copy of its read data because a stall can hold an entry
  in s3. No test would show a missing copy there, because a stale entry only loses a match
  candidate and still gives a valid block.

- en_lzc: most kinds of block take one cycle more than before the literal read queue was added.
  All stay within the bound (records every 288 bytes take 8,255 cycles).
- en_lzd: the parser takes a second sequence in one cycle only when that sequence cannot fail a
  check, and a pass whose two copies need two rows of one macro takes two cycles. Both cost rate
  only.
- en_dma: the rule that keeps a slow client from blocking the others relies on the per-client cap
  RD_CAP of 16 against the 64 read slots. The caps must be checked again when clients are added.
  A beat now reaches its client 8 cycles after its R beat instead of 5.
- en_dma serves a failed job's remaining reads with zero beats only after the client's ID has
  nothing outstanding, and issues no new read burst while it does. This slows the error path only.
  ``job_start`` clears a job's counts, so a job number must not be reused while bursts of its
  previous use are outstanding. en_host frees a job slot only after the job's bursts are done, so
  this holds today.
- en_host fetches one SQ entry per read command, at most one every 7 cycles, and writes one CQ entry
  every 5 cycles. A CQ entry already being written when a ring error arrives is still written.
- The drain bound of the en_host checker counts a job's len only for jobs admitted through ``adm``.
  A GET, SCRUB or MIGRATE adds only its latency term.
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
- en_get_out reads its destination list with a walker of its own (en_get_out_list) beside the SGL
  walker of en_dma, which has a single command port used by en_split. One walker with two command
  ports and an arbiter in en_dma would serve both.
- en_get_out relies on ``gstr`` carrying exactly clen bytes. Its destination-list client has 8
  credits, which keeps the full write rate at a 120-cycle latency only for list entries of 128
  bytes or more.
- The register-file macro models now return unknown data on a read of the word written in the same
  cycle. en_lzc's position table no longer does that. For en_tier_pool and en_dma_wr a checker saw
  no such read in their unit tests and seven top-level tests, which shows the runs, not a proof.
- The en_lzd tests cannot hold a 65,535-byte literal run, which does not fit a payload of at most
  65,535 bytes (they use 65,278 literals and a cut-off 65,535-byte length), and never use the
  offsets 65,520 to 65,523 and 65,525 to 65,531.
- In the constrained-random tests about one completion in six is INVALID, because they read back
  records that were never written (failed PUTs, refused MIGRATEs). top_random_reset relies on a
  JOBS wait, not on a check, to have every call kind in flight at the reset. The random tests and
  the MIGRATE tests never set the erase mask of a MIGRATE.
- The constrained-random tests and the larger GET tests take 2 to 6 minutes each on a loaded
  machine, above the aim of two minutes per test.
- The top-level tests do not check the CQ fields that the interface document leaves undefined
  (clen and result of a GET with DMA_ERROR, len of INVALID, the placement of a failed MIGRATE), and
  the MIGRATE tests lose shards only through CRC failures.
- The en_tier buffer-ownership proof reached step 35 of its depth of 38 on the current design and
  was stopped by a time limit, so it is undecided at depth 38 (``make formal``).
- The proofs are bounded except the en_rs bank proof and the en_dma order proof, and they run at
  small sizes in reduced configurations (see the verification document). ``make formal`` and
  ``make coverage`` are not run by CI because each takes 40 minutes or more.
