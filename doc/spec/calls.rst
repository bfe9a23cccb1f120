Calls, completions and errors
=============================

This document gives the behaviour of the four calls as seen from the host, and the rules that
several units share. The register map, memory layouts and status codes are in the interface
document. Requirements are numbered ``REQ-CALL-nnn`` for rules of the whole block, ``REQ-GET-nnn``
for en_get and ``REQ-LZD-nnn`` for en_lzd.

PUT
---

A PUT reads ``len`` bytes through the source list, compresses them in 64 KiB blocks, picks a tier,
stripes the compressed object over k data shards of buffers taken from the tier's pool, writes m
parity shards and the placement record, and completes.

- REQ-CALL-001: the shards, their CRC32C values, the record and the CQ entry of a PUT are exactly
  those of the layouts in the interface document, for the tier, profile, unit and pool that the
  policy selects at admission.
- REQ-CALL-002: every block of the compressed object decodes, with the LZ4 block format, to the
  corresponding block of the source, or is stored raw, and its header CRC32C is the CRC32C of that
  source block.
- REQ-CALL-003: every byte column of every stripe satisfies the code: parity row r equals the sum
  over data shards j of c(r, j) times data byte j, with units beyond the object's end counting as
  zero.
- REQ-CALL-004: the compressed bytes are a deterministic function of each block, whatever the memory
  latency, ready deassertion, interleaving of other jobs and the engine a block runs on.
- REQ-CALL-005: objects pass en_split, en_merge and en_stripe in admission order, and the blocks of
  one object leave en_merge in block order.
- REQ-CALL-006: PUT throughput over 16 back-to-back 1 MiB objects of 2:1 generated data, RS(8,3),
  16 KiB stripe unit and 10% random ready deassertion is at least 28 input bytes per cycle.
- REQ-CALL-007: the compressed size summed over the corpus is at most 108% of the lz4 library's
  default block compression of the same 64 KiB blocks.

Errors during a PUT
~~~~~~~~~~~~~~~~~~~

- REQ-CALL-010: SLVERR or DECERR on a burst of a job (source read, list fetch, shard write, record
  write) fails that job alone. Its units issue no further bursts for it, its buffers return to the
  pool store once none of its bursts is outstanding, and it completes DMA_ERROR. Other jobs complete
  as if it had not been there.
- REQ-CALL-011: an SQ fetch error or a CQ write error stops the queue (RING_ERROR). The queue's jobs
  in flight run to their end, their CQ writes are dropped and their job slots freed, and STATUS holds
  the SQ index of the first lost completion. Buffers of jobs whose writes completed stay with
  software, buffers of failed jobs return to the store. Other queues go on.
- REQ-CALL-012: an MSI write error sets MSI_ERROR and affects no job.
- REQ-CALL-013: a free-ring read error marks the pool failed, and admissions to it complete
  POOL_ERROR until software clears it.

Pools
~~~~~

- REQ-CALL-020: a buffer leaves a pool store only into one job, and is never owned by two jobs. It
  counts as held from allocation until its job's last write has its B response, or until a failure
  returns it to the store.
- REQ-CALL-021: an admission that store and free ring together cannot serve completes NO_BUFFER at
  once and takes nothing. An admission never waits on a buffer held by another job.
- REQ-CALL-022: refill reads of a pool are limited by the buffers stored plus refill reads in flight
  (64), never by held buffers, so a PUT waits on a ring read only when the store is empty while the
  ring has entries.
- REQ-CALL-023: a failed job's buffers go to a return store large enough for every buffer of 16 jobs
  and reach their pool again, so a return never waits for room.

Interrupts and drain
~~~~~~~~~~~~~~~~~~~~

- REQ-CALL-030: a queue with DRAIN set completes all of its jobs in flight within the bound of
  REQ-HOST-020 once the memory answers, and then reports DRAINED.
- REQ-CALL-031: a queue disabled while its jobs have 64 reads in flight fetches nothing more, and
  those jobs complete normally.

Reset
~~~~~

- REQ-CALL-040: a reset in mid-traffic returns the block to the reset state of the interface
  document. Software then reprograms it, and a PUT issued afterwards completes normally.

GET
---

A GET fetches the placement record, checks the shards and returns the object through the destination
list. It runs in two passes. The verify pass reads every shard that the erase mask does not name and
compares its CRC32C with the record, and the erasure set E is the named shards together with those
that failed. The decode pass then works stripe by stripe. Where E holds no data shard, the data
units are read in order. Otherwise, phase A streams the survivor set of the repair plan (interface
document, "Locally repairable codes") through en_rs, which rebuilds the erased data units into a
bank, and phase B emits the data units in order, re-reading survivors and draining rebuilt units
from the bank. Phase A of the next stripe overlaps phase B of the current one in the other bank. The
de-striped stream, cut at clen, is parsed block by block. Compressed blocks go to a free
decompressor with their expected length, raw blocks bypass, and the output is restored to block
order, checked against the header CRC32C and written.

The GET entry names the record (``record``), the destination list (``sgl``, ``sglcnt``) and the
erase mask. Mask bits at or above k + m are ignored. The record is checked before any shard read: a
version other than 1, k outside 1 to 16, m above 4, a unit code of 3, len or clen of 0, or a profile
whose current k, m and l differ from the record's completes INVALID with no other memory access.
Once the verify pass has left at most m erasures and the repair plan has found its rows, the
destination list is read in full, and exactly len bytes are written through it in list order, at any
byte alignment. An UNRECOVERABLE GET does not read the list. A list that holds fewer than len bytes
completes DMA_ERROR.

The compressed object is parsed as headers and payloads. A header with non-zero bits 30:17, a raw
block whose stored length differs from its block length, a compressed block whose stored length is 0
or not below its block length, or a last payload that does not end exactly at clen makes the GET
DATA_CORRUPT, and so do a decompressor error and a block CRC mismatch.

A profile loaded with coefficients that are not a Cauchy matrix, or an LRC, can give an erasure
pattern whose chosen rows have no inverse. Such a GET completes SINGULAR, reads no destination list
and writes nothing to the destination. When several failures meet, the status is the first of
DMA_ERROR, UNRECOVERABLE, SINGULAR and DATA_CORRUPT.

The CQ entry of a GET carries the record's tier, profile, unit, pool, clen and len, the erasure
set it used (named and CRC-failed, bits 19:0 of result) and the survivor set of its repair plan
(bits 51:32).

- REQ-GET-001: a GET with no erasure writes the original object to the destination list and
  completes OK.
- REQ-GET-002: with up to m shards erased, named or failing their CRC, the GET rebuilds them and
  writes the original object, unless its repair plan has too few rows (REQ-IF-065) or rows without
  an inverse (REQ-IF-066).
- REQ-GET-003: with more than m erasures the GET completes UNRECOVERABLE and writes nothing to the
  destination.
- REQ-GET-004: the CRC32C of every rebuilt shard is computed as it is emitted and compared with the
  record. A mismatch, a malformed compressed block, a wrong uncompressed length or a block CRC
  mismatch completes DATA_CORRUPT without a hang. The destination may be partly written.
- REQ-GET-005: the verify pass of the next job runs while the current job decodes, and the next
  job's first phase A starts in the free bank during the current job's last phase B.
- REQ-GET-006: degraded GET throughput with two data shards erased, on the PUT performance objects,
  is at least 24 output bytes per cycle.
- REQ-GET-007: the Gauss-Jordan inverter solves the e-by-e system for up to four erasures and caches
  the last four patterns, keyed by profile, erasure set and survivor set. A write to a profile's
  coefficients flushes that profile's entries.
- REQ-GET-008: the encoder and decoder roles of en_rs each own one bank and borrow the other only
  while the other role has no job in progress. A MIGRATE keeps both roles in progress from start to
  end, so each role uses its own bank only.
- REQ-GET-009: a GET whose rebuild matrix is singular completes SINGULAR, reads no destination
  list and writes nothing to the destination.

Decompressor
~~~~~~~~~~~~

- REQ-LZD-001: each en_lzd decodes up to two sequences per cycle into a 16-byte output lane and
  sustains at least 13 output bytes per cycle on the 2:1 generator.
- REQ-LZD-002: a copy whose offset is below 16, including offset 1 across the output lanes, is
  produced by replicating the pattern.
- REQ-LZD-003: a block with offset zero, an offset before the output start or a length past the end
  is rejected, and the engine is ready for the next block, without a hang.
- REQ-LZD-004: the oldest block in flight drains from its engine's history as it is produced. The
  other engine's output collects in its own history and drains at 32 bytes per cycle once its block
  is the oldest. An engine starts its next block only when its previous block is fully drained. In
  the history, copy reads come first, buffered output writes yield to them, and drain reads take the
  macros left free.

MIGRATE
-------

A MIGRATE names a placement record. The block evaluates its policy again at the current time and,
when the tier has changed, re-stripes the compressed object into buffers of the new tier's pool
without decompressing it.

The CQ entry of a MIGRATE that completes OK carries the new tier, profile, unit, pool, clen and len,
k' and m' in bytes 16 and 17 of result, and the erasure set in bits 51:32. For UNCHANGED it carries
the record's placement and a result of zero. After INVALID, TOO_LARGE, POOL_ERROR or NO_BUFFER,
bytes 8 to 23 are zero (REQ-IF-071), and after any other status they are not defined.

- REQ-GET-020: when the tier is unchanged, the MIGRATE completes UNCHANGED with no data movement.
- REQ-GET-021: before any allocation, the verify pass runs, and more than m erasures completes
  UNRECOVERABLE with no allocation and nothing written.
- REQ-GET-022: before allocation, clen with its last-stripe rounding is checked against k' buffers
  of the new pool. If it does not fit, the MIGRATE completes TOO_LARGE and the old record and
  buffers stay as they are.
- REQ-GET-023: the new record is written to the aux address only after every new shard write has an
  OKAY response and every rebuilt shard's CRC32C matches the old record. The record named by the
  command is never written.
- REQ-GET-024: every unsuccessful end after allocation (DMA_ERROR, SINGULAR, DATA_CORRUPT) returns
  all new buffers to the store and leaves the old buffers with the object.
- REQ-GET-025: on success the CQ entry reports the new placement, and the old buffers are released
  to software. The block never writes a free ring.
- REQ-GET-026: a MIGRATE whose rebuild matrix is singular completes SINGULAR and writes no new
  record.

SCRUB
-----

A SCRUB reads all k + m units of each stripe into an en_rs check operation (data units with the
code coefficients, each parity unit with coefficient 1 on its own row) and into per-shard CRCs.

The report buffer at aux holds auxlen entries. Failing stripes are written in stripe order while
there is room. The count in the CQ entry is that of every failing stripe, and the overflow flag is
set when it exceeds auxlen. The CQ entry also carries the record's placement, clen and len.

- REQ-GET-030: a stripe whose accumulator row is non-zero is reported as a scrub report entry, up to
  the report capacity.
- REQ-GET-031: the CQ entry carries the count of failing stripes, an overflow flag when the capacity
  was too small, and the mask of shards whose CRC32C does not match the record.
