Known issues
============

This list holds every feature that is not built yet, every test that fails, every missed target
and every weakness found by a test, a proof or by reading the design. Work may land with these
entries. A release has none of the first three kinds and no known data corruption or hang.

Features not built
------------------

- The read path is not built: en_get (GET, MIGRATE and SCRUB), the rebuild and check roles of en_rs
  with the Gauss-Jordan inverter, and the two en_lzd decompressors. en_host completes GET, MIGRATE
  and SCRUB commands INVALID, and the decoder-busy input of en_rs is held low in en_top. Their
  requirements are shown as not built in the matrix: REQ-GET-*, REQ-LZD-*. The design-review cases
  DR-1, DR-6, DR-8, DR-9, DR-13, DR-14 and DR-15 and the reload part of DR-4 wait for them. The
  degraded GET throughput target (at least 24 output bytes per cycle) has not been measured.
- The layout (``make pnr``), the equivalence check of the netlists and the gate-level run of one
  top-level test have not been run. ``make synth`` has been run (see the README).

Failing tests
-------------

- Under Verilator (``make coverage``), top_perf (seed 40) and top_no_buffer (seed 25) stop at the
  first clock edge while reset is asserted: the checker of the en_tier return store's RAM reports a
  write address of 382 outside its depth of 320. Both pass in the simulator. Either the RAM's write
  enable in en_tier is driven from state that reset does not clear, or the RAM checker needs to be
  disabled during reset. Because of this, ``make coverage`` exits non-zero and its figures come from
  the other 35 tests.

Missed targets
--------------

None of the measured targets is missed. The degraded GET target is not measured (above).

Weaknesses
----------

- en_lzc encodes at most one sequence per cycle. Data with about one sequence per window fills the
  sequence FIFO and stalls the window pipeline. A 64 KiB block of random bytes over an alphabet of
  eight letters runs at 6.8 bytes per cycle instead of 8. The output is unchanged.
- A raw block holds its compressor until en_merge has copied it out of the history, so four engines
  on incompressible data reach at most about 25.6 input bytes per cycle (the second limit of
  DR-16). Parity has its own write path, which removes the first limit. No incompressible RS(12,4)
  throughput run exists yet.
- en_tier can stall an admission while every free handle set is waiting to return to a pool whose
  store stays full. This takes many failed jobs on pools that then go idle, and clears once one of
  those pools is allocated from.
- en_dma serves a failed job's remaining reads with zero beats only after the client's ID has
  nothing outstanding, and issues no new read burst while it does. This slows the error path only.
  ``job_start`` clears a job's counts, so a job number must not be reused while bursts of its
  previous use are outstanding. en_host frees a job slot only after the job's bursts are done, so
  this holds today.
- en_host fetches one SQ entry per read command, at most one every 7 cycles, and writes one CQ entry
  every 5 cycles. A CQ entry already being written when a ring error arrives is still written.
- en_stripe serves one object at a time, and each object costs the last stripe's parity drain and
  about 40 cycles, so a stream of tiny objects runs at about one object per 52 cycles.
- A failed PUT can leave a complete-looking record at its record address, because the record is
  written once the shard commands are accepted. The interface document makes such a record
  undefined, and software must read a record only after an OK completion.
- PUT traffic reaches only about 11 read bursts in flight, because each compressor's source stream
  holds 32 beats of credit. The 120-cycle memory of the performance run is covered, but at a latency
  of 400 cycles PUT throughput falls to about 15 input bytes per cycle, and the read side of the
  64-burst limit is reached by no test (top_deep reaches 64 writes). REQ-CALL-031 asks for a queue
  disabled with 64 reads in flight, and top_disable_inflight runs it with the reads that PUT traffic
  reaches.
- The drain bound of the en_host checker (20,000 cycles from DRAIN or disable until the queue has no
  job) assumes that the units answer at once, as in the unit test and the proof. At top level, large
  objects at a long memory latency take longer and fire it, so top_disable_inflight uses 16 KiB
  objects.
- The proofs are bounded except the en_rs bank proof and the en_dma order proof, and they run at
  small sizes in reduced configurations (see the verification document). ``make formal`` is not run
  by CI, because the en_tier proof takes about 30 minutes and the en_host proof about 4.
