en_merge
========

en_merge rebuilds each object from the blocks of the four compressors. It takes the blocks strictly
in the order of the dispatch entries from en_split, puts the 8-byte block header in front of each
payload and packs headers and payloads without gaps into the object stream, 32 bytes per cycle.
Requirements are numbered ``REQ-MERGE-nnn``.

Design
------

The unit is a short pipeline:

1. Header fetch. When the head dispatch entry is valid and the compressor it names has
   ``binfo_valid`` high, the entry and the block info are taken in the same cycle. The header word is
   formed and pushed, with the compressor, job, object end, block size (``slen`` + 8) and the byte
   count of the last payload word, into a two-entry header queue. The job and tag of the block info
   are compared with the entry at this point.
2. Current block. The head of the header queue becomes the current block when the previous block's
   last payload word is taken, so consecutive blocks follow without an idle cycle. The object's
   running length is added up here, and the length at the end of the current block travels with it.
3. Chunk register. Each ``bdat`` word of the current block is registered as a chunk of up to 40
   bytes. The first word of a block carries the header in its low 8 bytes and the payload word above
   it. The last word carries ``slen mod 32`` bytes, or 32.
4. Packer. A residue of up to 39 bytes is kept. A chunk is shifted left by the residue length (0 to
   31 bytes) and joined behind it. When the sum reaches 32 bytes, the low 32 bytes are emitted and
   the rest becomes the new residue. When the residue itself holds 32 bytes or more, or it ends an
   object, it is emitted without taking a chunk. The shift amount is a register, so the shifter is
   five levels of byte multiplexers.
5. Object queue. A two-entry queue drives ``obj``, so ``obj_ready`` does not reach the compressors
   in the same cycle.

A word never holds bytes of two objects. The last word of an object carries ``last``, its byte count
(1 to 32) and ``clen``, the sum over its blocks of ``slen`` + 8.

Because the header travels with the first payload word, a block of full payload words runs at one
output word per cycle, and the 8 header bytes are made up by one residue-only cycle every fourth
block. ``bdat`` delivers one word per cycle, so a block whose last payload word does not complete an
output word leaves one cycle without output, and an object whose end spills past a word boundary
takes one cycle to flush.

``taken`` pulses one cycle after the last ``bdat`` word of a block is accepted. Block info of the
next block may be taken before the data of the previous block of the same compressor has finished.

Ports
-----

The parameter ``WORD_BYTES`` (default 32) sets the width of ``bdat`` and ``obj``. The design uses 32;
the proof uses 8. Per-compressor fields are packed with compressor i in the slice ``[i*W +: W]``.

================ ===== ====== ==========================================================
Port             Dir   Width  Description
================ ===== ====== ==========================================================
clk              in    1      clock
rst_n            in    1      asynchronous reset, active low
disp_valid       in    1      dispatch entry from en_split
disp_ready       out   1
disp_eng         in    2
disp_job         in    4
disp_tag         in    3
disp_last        in    1      last block of the object
taken            out   1      pulse: a block has been taken
binfo_valid      in    4      finished block of compressor i
binfo_ready      out   4
binfo_job        in    16     4 per compressor
binfo_tag        in    12     3 per compressor
binfo_slen       in    68     17 per compressor, stored length, 1 to 65536
binfo_raw        in    4
binfo_crc        in    128    32 per compressor
bdat_valid       in    4      payload words of compressor i
bdat_ready       out   4
bdat_data        in    1024   256 per compressor, low bytes first
bdat_last        in    4      last payload word of the block
obj_valid        out   1      object stream to en_stripe
obj_ready        in    1
obj_data         out   256    low bytes first
obj_bytes        out   6      valid low bytes, 1 to 32, 32 except on the last word
obj_last         out   1      last word of the object
obj_job          out   4
obj_clen         out   32     compressed length, valid with ``obj_last``
merge_order_err  out   1      sticky: a block's job or tag differed from its dispatch entry
================ ===== ====== ==========================================================

Block header
------------

============ ============================================
Bits         Field
============ ============================================
16:0         ``slen``
30:17        zero
31           ``raw``
63:32        ``crc``
============ ============================================

The header is written little-endian, so bytes 0 to 3 hold ``slen`` and ``raw`` and bytes 4 to 7 hold
the CRC32C.

Order errors
------------

A block whose job or tag differs from its dispatch entry means that en_split and a compressor
disagree about the dispatch order, which the design excludes. en_merge still emits the block in the
entry's place and sets ``merge_order_err``, which stays set until reset.

Requirements
------------

- REQ-MERGE-001: the block info of a block is taken only from the compressor named by the head
  dispatch entry and in the same cycle as that entry, and payload words are taken only from the
  compressor of the current block.
- REQ-MERGE-002: ``merge_order_err`` is set in the cycle after a block info is taken whose job or tag
  differs from its dispatch entry, and stays set until reset. It is never set when the compressors
  return the blocks they were given.
- REQ-MERGE-003: every block is preceded in the object stream by its 8-byte header, with ``slen`` in
  bits 16:0, ``raw`` in bit 31, zero in bits 30:17 and the CRC in bits 63:32.
- REQ-MERGE-004: the object stream holds the headers and payloads of an object's blocks in dispatch
  order without gaps, every word holds 32 bytes except the object's last word, which holds 1 to 32,
  and no word holds bytes of two objects.
- REQ-MERGE-005: the last word of an object has ``obj_last`` set and ``obj_clen`` equal to the sum of
  ``slen`` + 8 over its blocks, and every word carries the object's job.
- REQ-MERGE-006: payload bytes of the last ``bdat`` word beyond ``slen`` never reach the object stream.
- REQ-MERGE-007: ``taken`` pulses exactly once per block, one cycle after its last payload word is
  accepted.
- REQ-MERGE-008: with ready compressors and a ready object stream, a run of blocks of full payload
  words takes at most one cycle per output word plus two cycles per block.
- REQ-MERGE-009: a block that finishes before an earlier-dispatched block of another compressor waits
  for its turn. This holds for back-to-back single-block objects and for a 9-block object followed
  by a 1-block object.

Verification
------------

The testbench ``dv/unit/en_merge`` hands blocks to the compressors and queues their dispatch entries
as en_split would, with at most eight blocks in flight, and behavioural compressors that finish each block after its own random delay, so
blocks complete out of order. Every byte of the object stream is compared with a model built from the
block list, with random ``obj_ready``. The bound checker ``en_merge_chk`` rebuilds the expected stream
from the dispatch entries, block info and payload words it observes and asserts that every output
byte, object end and ``clen`` matches.

======================== ======================================================================
Test                     Case
======================== ======================================================================
en_merge_random          60 objects, block sizes up to 300 bytes, stalls on every interface
en_merge_small           80 objects of blocks up to 40 bytes, heavy stalls
en_merge_full            no stalls, blocks up to 100 bytes
en_merge_swap            late single-block object ahead of an early one, a 9-block object
                         followed by a 1-block object (REQ-MERGE-009)
en_merge_rate            64 KiB blocks, no stalls (REQ-MERGE-008)
en_merge_badtag          one block returned with a wrong tag sets ``merge_order_err``
                         (REQ-MERGE-002)
======================== ======================================================================

The proof in ``formal/en_merge`` runs en_merge with 8-byte words (``WORD_BYTES`` = 8), three blocks
of 1 to 20 payload bytes on four symbolic compressors, in two or three objects, with every interface
stalling at will. Each payload byte encodes its block and offset. One stream position, free but fixed
for the whole trace, is compared wherever it appears in the object stream, so the assertion holds for
every position, and with it every block of every object is delivered once and in order. Object ends,
``clen``, the job and the byte counts are asserted on every word. The bound checker states the same
property for the full width as the concurrent assertion ``a_obj_stream``.

The proof is bounded. Its cover task reaches the end of the second object at step 11, and the
assertions hold to a depth of 13 steps.
