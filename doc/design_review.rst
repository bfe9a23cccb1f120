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
     - en_get not built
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
     - runs: en_rs_encode; the GET part waits for en_get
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
     - en_lzd not built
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
     - en_get not built
   * - DR-9
     - At one sequence per cycle a decompressor gives 10 to 11 bytes per cycle on 2:1 data, and
       two give about 21.
     - high
     - Each en_lzd decodes up to two sequences per cycle (REQ-LZD-001).
     - make perf, per-engine rate, and a unit test with runs of minimum-length sequences.
     - en_lzd not built
   * - DR-10
     - A table entry of block 0 is hit in block 4, whose bytes at that position differ, and the
       match decodes wrong.
     - high
     - A 4,096-bit valid vector per compressor, cleared in one cycle at block start.
     - en_lzc unit test: consecutive blocks on one engine repeating strings of the first at other
       positions, decoded by the lz4 library and compared with the model.
     - runs: lzc_dr10
   * - DR-11
     - A long match at offset 288 makes every read of a row period touch the macro of the pending
       write, and the engine stalls one window in five.
     - medium
     - A history write buffer of three rows with forwarding.
     - en_lzc unit test: records repeating every 288 bytes, cycles per block measured.
     - runs: lzc_dr11 (no stall, 8,253 cycles per 64 KiB block)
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
     - en_get not built
   * - DR-14
     - A MIGRATE's record write succeeds before a shard write fails. The record then names the
       returned buffers, and the object is lost.
     - high
     - The new record goes to the aux address, only after every shard write is OKAY and every
       rebuilt CRC matches. The named record is never written (REQ-GET-023).
     - Top-level MIGRATE with a shard write SLVERR; in the test plan.
     - en_get not built
   * - DR-15
     - Four unrecoverable MIGRATEs into RS(12,4) each keep 16 new buffers, and the pool hangs.
     - high
     - The verify pass runs before allocation, and every unsuccessful end after allocation returns
       the new buffers (REQ-GET-021, REQ-GET-024).
     - Top-level MIGRATE with m + 1 failing shards, then PUTs to the new pool; in the test plan.
     - en_get not built
   * - DR-16
     - Incompressible RS(12,4) data sends data and parity through one 32-byte path, which limits
       input to 24 bytes per cycle. Raw blocks held in history limit four engines to 25.6.
     - high
     - Parity has its own CRC and its own write client beside the data path. The raw-block limit
       remains.
     - An incompressible RS(12,4) throughput run; in the test plan.
     - parity path built; raw-block limit open (known issues); no RS(12,4) run yet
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
