en_split
========

en_split turns each source plan into 64 KiB blocks and keeps the four compressors fed. It walks the
object's source list once through the SGL walker in en_dma, cuts the segments at 64 KiB object-offset
boundaries, gives each block to a free compressor and queues the block's reads on that compressor's
read client. A dispatch entry for every block goes to en_merge, which takes the finished blocks back
in the same order. Requirements are numbered ``REQ-SPLIT-nnn``.

Design
------

A plan is accepted when the two-entry plan queue has room and the list command register is free. The
list command (``sgl_cmd``) is issued from that register, so the walk of the next object's list
overlaps the cutting of the current one. The walker's segments pass through a four-entry segment
queue into the cutter.

The cutter holds one object, one open block and one segment. Each cycle it does one of these steps:

1. If no block is open and blocks of the object remain, it offers the next block to the
   lowest-numbered compressor whose ``blk_ready`` is high, provided fewer than eight blocks are in
   flight. The transfer, the dispatch entry and the opening of the block happen in the same cycle.
2. If a block is open, it emits one read command for the part of the current segment that falls in
   the block: ``min(segment rest, block rest)`` bytes at the segment's current address. The command
   ends the block (``eop``) when it reaches the block's last byte.
3. A segment that arrives after the object's last byte, or after the list failed, is dropped.

The block length is 65536 bytes, except for the last block of the object, which holds
``len mod 65536`` bytes or 65536 when that is zero. The tag is the block index modulo 8. Segment and
block rests are compared on 17 bits, and the next segment address and rest are computed in parallel
with the comparison, so one command can be emitted every cycle.

Read commands go into a 16-entry queue per compressor, and each queue drives its own read client
(clients 2 to 5). A client that stalls holds back only its own queue until that queue is full. en_dma
issues each burst against the compressor's input credit, so a command may cover a whole segment piece
of up to 64 KiB.

Blocks in flight are counted from dispatch to the ``taken`` pulse of en_merge. Because the tag has
three bits, at most eight blocks may be in flight. The count covers all objects, so a tag is never
reused while an older block with the same job and tag is still held anywhere.

Ports
-----

Widths of job (4), tag (3), engine (2) and block length (17) are those of ``en_defs.vh``. Per-compressor
fields are packed with compressor i in the slice ``[i*W +: W]``.

================= ===== ====== ==========================================================
Port              Dir   Width  Description
================= ===== ====== ==========================================================
clk               in    1      clock
rst_n             in    1      asynchronous reset, active low
splan_valid       in    1      source plan from en_tier
splan_ready       out   1
splan_job         in    4
splan_len         in    32     object length, 1 to 2^32 - 1
splan_sgl         in    64     list address
splan_sglcnt      in    16     list entries
sgl_cmd_valid     out   1      list walk command to en_dma
sgl_cmd_ready     in    1
sgl_cmd_addr      out   64
sgl_cmd_cnt       out   16
sgl_cmd_job       out   4
sgl_seg_valid     in    1      list segment from en_dma, in list order
sgl_seg_ready     out   1
sgl_seg_addr      in    64
sgl_seg_len       in    32
sgl_seg_last      in    1      last segment of the list
sgl_seg_err       in    1      the list could not be read
blk_valid         out   4      block to compressor i
blk_ready         in    4      compressor i can take a new block
blk_job           out   16     4 per compressor
blk_tag           out   12     3 per compressor
blk_len           out   68     17 per compressor
rd_cmd_valid      out   4      read command on client 2 + i
rd_cmd_ready      in    4
rd_cmd_addr       out   256    64 per compressor
rd_cmd_len        out   96     24 per compressor, 1 to 65536
rd_cmd_job        out   16
rd_cmd_tagged     out   4      always 1
rd_cmd_eop        out   4      last command of the block
disp_valid        out   1      dispatch entry to en_merge
disp_ready        in    1
disp_eng          out   2
disp_job          out   4
disp_tag          out   3
disp_last         out   1      last block of the object
taken             in    1      pulse: en_merge has taken a block
split_short_valid out   1      pulse: the job's list ended before len bytes
split_short_job   out   4
================= ===== ====== ==========================================================

``blk_valid[i]`` is raised only in a cycle where ``blk_ready[i]`` is high, so every offer completes
in the cycle it is made. ``blk_ready`` must therefore not depend on ``blk_valid``.

Short and failed lists
----------------------

A DMA error must not shorten any stream, so the rest of the object is still cut into blocks,
dispatched and read. When the list ends before ``len`` bytes, or a segment arrives with ``err`` set,
every remaining byte is requested with commands at address 0: one command for the rest of the block
that was open and one for each later block, each with ``eop``. en_dma serves these reads of a failed
job locally with zero beats flagged ``err``.

A list that ends early is not seen by en_dma as an error, so en_split reports it with a one-cycle
pulse on ``split_short_valid`` carrying the job. en_dma ORs the pulse into the job's bit of
``job_err``. The pulse is also given for a segment with ``err`` set, where it is redundant. Segments
that follow an ``err`` segment are dropped up to the one with ``last`` set. The walker must end every
list with a segment that has ``last`` set, also after an error, because the next object's list is
recognised by it. The address-0 commands wait
until two cycles after the pulse, so the job is marked failed before the first of them reaches
en_dma.

Requirements
------------

- REQ-SPLIT-001: plans are processed in the order they are accepted, and each accepted plan issues
  exactly one ``sgl_cmd`` with ``addr`` = ``sgl``, ``cnt`` = ``sglcnt`` and the plan's job.
- REQ-SPLIT-002: an object of ``len`` bytes is dispatched as ceil(len / 65536) blocks in object order.
  Every block carries the object's job and the tag (block index mod 8), and its length is 65536 except
  for the last block, which holds the remaining bytes.
- REQ-SPLIT-003: at most one block is dispatched per cycle, and only to a compressor whose
  ``blk_ready`` is high in that cycle.
- REQ-SPLIT-004: the read commands of a block are issued on the client of the compressor that took
  it, in object order, with the job and ``tagged`` = 1. Their addresses and lengths are the list's
  segments clipped to ``len`` and cut at every 64 KiB object offset, their lengths add up to the
  block length, and ``eop`` is set on exactly the block's last command.
- REQ-SPLIT-005: one dispatch entry per block is pushed in dispatch order with the compressor, job,
  tag and ``last`` = 1 on the object's last block.
- REQ-SPLIT-006: at most eight blocks are in flight between dispatch and the ``taken`` pulse.
- REQ-SPLIT-007: segments beyond the object's ``len`` bytes are consumed and issue no read, and the
  next object's list starts after the segment with ``last`` set.
- REQ-SPLIT-008: when the list ends before ``len`` bytes or delivers a segment with ``err``, every
  remaining block is still dispatched, the missing bytes are requested with ``eop``-terminated
  commands at address 0 (the rest of the open block, then each later block whole), and
  ``split_short_valid`` pulses exactly once with the job.
- REQ-SPLIT-009: ``split_short_valid`` pulses at least two cycles before the first address-0 command
  of the job is presented on ``rd_cmd``.
- REQ-SPLIT-010: read commands of different compressors are queued separately, 16 per compressor, and
  a stalled client stops the cutter only when the open block's queue is full.
- REQ-SPLIT-011: with segments of 4 KiB or more, ready clients and compressors that take 8 bytes per
  cycle each, a run of back-to-back objects completes within 2 % plus 500 cycles of len / 32 cycles.

Verification
------------

The testbench ``dv/unit/en_split`` drives random plans through a behavioural list walker, random
compressor readiness and random client stalls, and checks every dispatched block and every read
command against a model of the cutting rule. Lists cover random segment sizes and unaligned
addresses, lists longer than ``len``, short lists and failed lists with and without segments after
the failure. The bound checker ``en_split_chk`` asserts the handshakes, the in-flight limit, the
per-block command sums and the dispatch order.

In ``en_split_stall`` the blocks are steered to chosen compressors and one client is held stalled
while every other interface stays ready. Whenever the design has been idle for 64 cycles, the
testbench replays the cutting order against the 16-entry queue of the stalled client and the
in-flight limit, and compares the blocks dispatched and the commands received by the other clients
with that replay. The stalled client then takes one command and the comparison is repeated, so the
point where the cutter stops is checked to the command. Between these stalls the client runs freely
for a while, and all commands must still arrive in order.

======================== ======================================================================
Test                     Case
======================== ======================================================================
en_split_random          40 objects, random list endings, stalls on every interface
en_split_slowlist        slow list walker
en_split_slowtaken       slow ``taken``, so the in-flight limit is reached
en_split_rate            large segments, compressors at 8 bytes per cycle (REQ-SPLIT-011)
en_split_stall           small segments, one client stalled and released a command at a time
                         (REQ-SPLIT-010)
======================== ======================================================================
