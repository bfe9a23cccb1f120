en_hfc
======

en_hfc stands between the plan and object sources and en_stripe. It takes every plan from en_tier
in plan order and passes it on to en_stripe, takes the plan's object from en_merge (``obj``, PUT) or
from en_get (``mobj``, MIGRATE), codes the blocks of objects whose plan has the format bit set as
the archive format document defines, and passes every other object through. It counts the bytes
it emits and gives that count as clen on the object's last word. Requirements are numbered
``REQ-HFC-nnn``.

Ports
-----

=========== ===== ==============================================================================
Port        Dir   Fields
=========== ===== ==============================================================================
pin         in    valid/ready, job[3:0], k[4:0], m[2:0], l[2:0], profile[2:0], unit[1:0],
                  pool[3:0], tier[1:0], policy[5:0], len[31:0], ctime[63:0], rec[63:0], mig, fmt
pout        out   the same fields, to ``wplan`` of en_stripe
obj         in    valid/ready, data[255:0], bytes[5:0], last, job[3:0], clen[31:0]; from en_merge
mobj        in    the same fields; from en_get
sobj        out   the same fields, to ``obj`` of en_stripe for a plan with mig = 0
smobj       out   the same fields, to ``mobj`` of en_stripe for a plan with mig = 1
busy        out   [3:0] fill, code construction, encoding and drain in progress, read in ARC_BUSY
=========== ===== ==============================================================================

``data`` is low byte first and ``bytes`` counts the valid bytes (1 to 32) from lane 0. ``clen`` of
``sobj`` and ``smobj`` is the number of bytes the unit has emitted for the object, valid on the
last word. ``job`` passes through.

Objects are served strictly in plan order, one at a time. A plan is passed on through a queue of
at least two entries, so the unit can work on the object of one plan while en_stripe still holds
the previous one. The object of a plan with mig = 0 is taken only from ``obj`` and that of a plan
with mig = 1 only from ``mobj``.

Structure
---------

================ ==============================================================================
Module           Contents
================ ==============================================================================
en_hfc           plan queue, object choice, pass-through, block framing, block and output
                 buffers, sequencing of blocks
en_hfc_drain     drain of pass segments and blocks in order, output queue, clen
en_hfc_code      fill side: classification at 16 bytes per cycle, the 12 stream histograms,
                 code construction of both classes, stream lengths and the choice of form
en_hfc_class     LZ4 byte classifier of LANES bytes per step (16 in en_hfc_code and in the
                 encoder)
en_hfc_hist      histograms of the 12 streams
en_hfc_build     code construction
en_hfc_enc       encoder: code tables (two banks), 8 source bytes per cycle into 12 bit packers
================ ==============================================================================

Interface of en_hfc_code
~~~~~~~~~~~~~~~~~~~~~~~~

=========== ===== ==============================================================================
Port        Dir   Fields
=========== ===== ==============================================================================
blk         in    valid/ready, raw, len[16:0]: a block of a coded object starts its fill; ready
                  is high when the histograms are free
fill        in    valid/ready, data[255:0], bytes[5:0]: the block's payload, 32 bytes per word
                  except the last
tab_free    in    the encoder's idle table bank may be written
tab         out   valid, cls (0 literal, 1 sequence), sym[7:0], len[3:0], code[10:0]: 512
                  writes per kept block, symbol 0 to 255 of class 0, then of class 1
res         out   valid/ready, parse, keep, lit[16:0], seq[16:0], plen[16:0], slen[191:0]
=========== ===== ==============================================================================

Every block announced on ``blk`` gets exactly one ``res``, in order. ``parse`` is set when the
source form is raw or parses as LZ4. ``keep`` is set when the archive form is used, and then the
512 table writes precede ``res``, ``plen`` is the archive payload length and ``slen`` holds the byte
length of stream i in bits 16i+15:16i. With ``keep`` clear nothing is written to the tables.

Unit top (en_hfc)
-----------------

en_hfc keeps every plan, l included, in a two-entry plan queue on its way to ``pout`` and copies
the plan's mig and fmt bits into a four-entry order queue, whose head waits in a register slice. ``pin_ready`` is
low while either queue is full. The head of the order queue selects the source of the next object
(``obj`` for mig = 0, ``mobj`` for mig = 1) and the output that carries it (``sobj`` or
``smobj``). The head is removed when the last byte of the object has been framed, and only then is
the next object read.

An object with fmt = 0 is passed word by word, unchanged, through a four-word pass queue and a
four-word output queue. An object with fmt = 1 is framed into blocks in a 96-byte window that
takes an input word whenever it holds 64 bytes or fewer and releases one step per cycle: the 8-byte
header, or up to 32 bytes of payload. Because the window decides on its own count, ``obj_ready``
and ``mobj_ready`` depend on registered state only. Every header is sorted into one of three
kinds.

============================================== ===================================================
Header                                         Handling
============================================== ===================================================
archive and raw clear, or raw set alone,       coded candidate: payload into a block buffer and
stored length 1 to 65536                       to ``fill`` of en_hfc_code
archive set alone, stored length 1 to 65536    passed with its payload through the pass queue
stored length 0 or over 65536, or both bits    passed with every later byte of the object
set
============================================== ===================================================

A coded candidate needs a free block buffer and ``blk_ready``. Its payload is written to the block
buffer from word 0 on and sent to ``fill`` through a two-word queue, 32 bytes per word except the
last. The CRC32C of the payload is computed on the words as they leave that queue and is kept with
the block for the descriptor.

When ``res`` arrives (in ``blk`` order), a block with keep and parse set is coded. Any other block
is drained from its block buffer unchanged. Blocks are started on the encoder in fill order, and
each needs an idle encoder, a loaded table bank and a free output buffer. The encoder writes the
header, the descriptor and the 12 streams into the output buffer, and the drain reads them out.

The drain (en_hfc_drain) follows a ticket queue of eight entries that is written in object byte
order. A ticket is either a pass segment, which moves pass-queue words until the word that ends
the segment, or a block, which takes the next drain command. Drain commands are written in fill
order by the sequencer and tell whether the block comes from a block buffer (unchanged) or from an
output buffer (coded). The drain issues one buffer read per cycle while the output queue has room.
The byte count of the object is kept at the input of the output queue, and ``clen`` is that count
on the object's last word. A register slice after the output queue drives ``sobj`` and ``smobj``
from flops.

Buffers
~~~~~~~

=============== ========= ================= ======================================================
Buffer          Macros    Words x bits      Held
=============== ========= ================= ======================================================
block buffer 0  8         2048 x 256        from ``blk`` to the end of the block's encoding, or to
block buffer 1  8         2048 x 256        the end of its unchanged drain
output buffer 0 8         2048 x 256        from the start of the encoding to the end of the drain
output buffer 1 8         2048 x 256
=============== ========= ================= ======================================================

All four are en_ram_sp, so the unit uses 32 fakeram7_256x256 macros. A block buffer is written by
the framing and read by either the encoder or the drain, and an output buffer is written by the
encoder and read by the drain. Each buffer has one user at a time, so the single port is never
shared within a cycle. The code tables, queues and records are flops.

An output buffer holds a coded block in regions that start on word boundaries.

================ ==================================== ============================================
Region           Words                                Contents
================ ==================================== ============================================
head             0 to 9                               header (8 bytes) and descriptor (296 bytes),
                                                      word 9 holds 16 bytes
stream s         from 10 + sum of ceil(slen_t / 32)   stream s, zero-padded to a whole word
                 over t < s
================ ==================================== ============================================

Because a kept block has plen + 512 <= n <= 65536, the regions end at word 2045 or below.

Order rules
~~~~~~~~~~~

- Objects are taken and emitted one at a time, in plan order, and the output of one object never
  shares a word with the next.
- Blocks of an object leave in object order. A pass segment (an archive block, the tail after a
  bad header, a block cut short by the end of the object) waits in the pass queue behind any older
  block that is still being coded or drained. When the pass queue and the ticket queue are full,
  framing stops and the source is held.
- The coded form of a block is written in this order: header with the archive bit set, raw clear,
  stored length plen and the CRC32C field of the input header, then the descriptor, then streams 0
  to 11. A stream of length 0 gives no word.
- An unchanged block leaves as its 8-byte header in a word of its own, then its payload in words
  of 32 bytes, the last one partial.

Objects cut short
~~~~~~~~~~~~~~~~~

When an object ends inside the header of a block, the bytes of that header pass as one word with
``last``. When it ends inside a coded candidate, the block is marked cut short, and the fill is
completed with words of zeros so that en_hfc_code still receives the announced length. Its result
is taken and ignored, its table writes are left in the idle bank, which is not marked loaded, and
the block drains unchanged with the bytes received. A block passed through the pass queue simply
ends with the object.

Cycle counts
~~~~~~~~~~~~

=========================================== =====================================================
Case                                        Cycles
=========================================== =====================================================
fmt = 0 word, ``obj`` to ``sobj``           4, one word per cycle, 1 idle cycle between objects
archive or bad-header block, pass segment   one step per cycle (header, then 32-byte words)
fill of a coded candidate                   ceil(n / 32) words at the rate of ``fill_ready``
encoding of a kept block (en_hfc_enc)       ceil(n / 16) + 40 at most, plus packer stops
drain of a coded block                      10 + sum of ceil(slen_s / 32), plus one per empty stream
drain of an unchanged block                 1 + ceil(n / 32)
=========================================== =====================================================

The encoder takes 16 source bytes per cycle, twice the rate of the budget, so that the per-block
overhead and the classifier's slower windows never bring the unit below 8 bytes per cycle. In the
steady state of 2:1 blocks the fill and the code construction set the pace. A block buffer is free
again when the encoding of its block ends, and the fill of the next block into it (about 2,050
cycles at 16 bytes per cycle) and its construction overlap the encoding of the block before. The
drain of a coded block (about 1,030 words) runs during the encoding of the next one.

``busy`` bit 0 is high while a payload is framed into a block buffer or the fill queue holds a
word, bit 1 while a filled block waits for its result, bit 2 while the encoder works and bit 3
while the drain moves a segment or block.

Encoder (en_hfc_enc)
--------------------

en_hfc_enc codes one block at a time from a block buffer into an output buffer. It is started with
the block's source length n, raw bit, L_total, S_total, plen, stream lengths, the CRC32C field of
the input header and the CRC32C of the source form.

The encoder first spends 12 cycles on the head. It writes words 0 to 9 of the head region from the
block's fields and the code lengths of the active table bank, and computes the first word of each
stream region. It then reads the block buffer through a two-word read-ahead queue and feeds the
classifier (en_hfc_class with LANES = 16, the parameter LANES of en_hfc_enc) 16 bytes per cycle
through a register slice. The classified steps pass four pipeline stages.

========= ========================================================================================
Stage     Work
========= ========================================================================================
1         code and length of each lane from the active bank, literal and sequence ranks within
          the step, stream of each lane from the running literal (mod 8) and sequence (mod 4)
          counts
2         codes dealt to slots of the streams: at most two to each literal stream and four to each
          sequence stream, the slot given by the rank of the symbol within its class in the step
3         the slots of each stream joined pairwise into one left-aligned field of up to 44 bits
4         12 bit packers, each a 256-bit word filled from its most significant bit and one pending
          full word
========= ========================================================================================

A pending word is written to the stream's next word in the output buffer, one write per cycle,
lowest stream first. Bytes are reversed on the way, so that the first bits of a stream land in
byte lane 0. The pipeline stops for one cycle when a stream that receives codes holds a pending
word and 212 or more bits, because the codes of the step could overflow it. The streams produce
at most 176 bits (0.69 words) per cycle and about 0.4 words per cycle on 2:1 blocks, and a packer
needs at least five steps to refill, so stops are rare. After the last step the packers write
their partial words, zero-padded, and the encoder reports done and releases the table bank.

Code tables
~~~~~~~~~~~

The tables are two banks of 512 entries (class and symbol), each a 4-bit length and an 11-bit
code, in flops. Codes are stored left-aligned so that the packers place them with one shift.
Writes on ``tab`` go to the write bank, and ``tab_free`` is high while that bank is not loaded. A
``res`` with keep set for a block that is not cut short marks the write bank loaded and makes the
other bank the write bank. The encoder reads the banks in the same order and frees each bank when
its block is done.

Measured rates
~~~~~~~~~~~~~~

Six 2:1 blocks of 32,465 to 34,391 source bytes were each encoded in 35 to 39 cycles more than
one step per 16 bytes (2,065 to 2,185 cycles). With a code side that fills at 16 bytes per cycle
and builds a code in about 1,500 cycles, the blocks followed each other every 2,900 to 3,200
cycles, which is 10 to 11 source bytes per cycle. Objects with fmt = 0 and archive blocks of 60,000
bytes passed at 32 bytes per cycle.

Where requests meet
-------------------

- A MIGRATE plan between PUT plans. Its object is read only from ``mobj``. While it is the head of
  the order queue, ``obj_ready`` stays low even when en_merge offers words, and the PUT objects
  behind it wait. The MIGRATE object leaves on ``smobj``, and the next PUT object starts on
  ``sobj`` only after its last word.
- A block that passes behind a block being coded. Its header and payload enter the pass queue and
  wait for the coded block to drain. Framing goes on until the pass queue or the ticket queue is
  full, and then holds the source.
- An abort in mid-block. The object ends inside a block, and that block's bytes leave unchanged with
  ``last`` as described under "Objects cut short". The next plan's object is read as soon as the
  padding of the fill is done.
- A reset in mid-block. ``rst_n`` clears the queues, the block and output buffer records, the table
  bank flags, the encoder and the drain. Everything in flight is dropped and nothing of it is
  emitted after the reset. The contents of the buffers and tables are not cleared, and none of them
  is read before it is written again.

Requirements of en_hfc and en_hfc_enc
-------------------------------------

- REQ-HFC-001: every plan taken on ``pin`` leaves on ``pout`` unchanged and in order, and
  ``pin_ready`` is low only while the plan queue (2 entries) or the order queue (4 entries) is
  full. ``obj_ready`` and ``mobj_ready`` depend on registered state only.
- REQ-HFC-002: the object of a plan with mig = 0 is read only from ``obj`` and leaves only on
  ``sobj``, that of a plan with mig = 1 only from ``mobj`` and ``smobj``, one object at a time and
  in plan order.
- REQ-HFC-003: an object with fmt = 0 leaves word for word with its data, bytes, last and job
  unchanged, at one word per cycle, with ``sobj_valid`` four cycles after the first word is taken
  on an idle unit.
- REQ-HFC-004: an object with fmt = 1 leaves as the archive format document defines for its blocks,
  headers and aborts (REQ-ARC-040, REQ-ARC-060 to REQ-ARC-062), with ``job`` of its input.
- REQ-HFC-005: every output word holds 1 to 32 bytes of one object, and ``clen`` on the last word
  equals the bytes emitted for the object.
- REQ-HFC-006: a coded block leaves as a header with archive set, raw clear, stored length plen and
  the input CRC32C field, the descriptor with the CRC32C of the source form, and the 12 streams.
- REQ-HFC-007: a block that is not coded leaves after every older block of its object and before
  every younger one.
- REQ-HFC-008: with a classifier that delivers 16 bytes per cycle, the encoder codes a block of n
  source bytes within ceil(n / 16) + 40 cycles of its start plus one cycle per packer stop, and
  the unit sustains at least 8 source bytes per cycle on 2:1 blocks.
- REQ-HFC-009: table writes go only into the bank that is not loaded, and ``tab_free`` is high
  exactly while that bank is not loaded.
- REQ-HFC-010: every word of the head and stream regions is written once per coded block, and
  every block buffer word of the block is read once.
- REQ-HFC-011: ``busy`` reports fill, code construction, encoding and drain as listed under "Cycle
  counts".
- REQ-HFC-013: after ``rst_n`` the unit emits nothing of the plans and objects that were in flight.

Checkers
--------

================ ================================================================================
Checker          Assertions
================ ================================================================================
en_hfc_chk       stable ``pout``, ``sobj`` and ``smobj`` while stalled (and the same of ``obj`` and
                 ``mobj`` as assumptions), at most one output and one input active, 1 to 32 bytes
                 per word, objects read from the plan's source and emitted in plan order with their
                 job, clen equal to the bytes emitted, fmt = 0 objects as long as their input, no
                 more plans out than in, block and output buffers taken only when free and freed
                 only when held
en_hfc_enc_chk   table writes and bank loads only into the idle bank, start only when idle and held
                 while not taken, reads and writes only while busy, block buffer read once in
                 order, every head and stream word written once, counts complete at done
en_hfc_drain_chk stable outputs while stalled, one command per block ticket and none per pass
                 ticket, one buffer read at a time, output buffer read only when full and below
                 word 2046, 1 to 32 bytes per word, clen equal to the bytes of the object
================ ================================================================================

Fill side (en_hfc_code)
-----------------------

en_hfc_code takes the source form of each coded block, classifies its bytes, counts them in the 12
stream histograms and builds the canonical codes of both classes. The payload arrives on ``fill``
as 32-byte words, which are split into two 16-byte steps for en_hfc_class, so a word is taken at
most every second cycle. The classified bytes go straight into en_hfc_hist, which never stalls.
When the histograms hold the whole block, en_hfc_build reads them, writes the code tables when the
block is kept and returns ``res``. The histograms are cleared from a register one cycle after the
``blk`` transfer, ahead of the block's first classified step.

One block is filled at a time. ``blk_ready`` is low from a block's ``blk`` transfer until the build
of that block has read the histograms for the last time, which happens before its table writes. The
next block's fill can therefore run while the previous block writes its tables and waits on
``res_ready``, and its build starts once that ``res`` is taken.

en_hfc_code meets the 2.083 ns clock in synthesis at the slow corner by the estimate of the layout,
with 69 ps to spare, in about 427,000 cells of which 82,000 are registers. The 12 histograms take
44,000 of the registers. The latest path runs from the classifier's slot select to its sequence
marks.

Decisions where the archive format leaves the interface open:

- ``tab_code`` holds the codeword right-aligned, in bits ``len``-1 to 0, with bit ``len``-1 sent
  first. Bits above the length are zero, and a symbol of length 0 has code 0.
- A table write is issued in the cycle after ``tab_free`` is seen high. ``tab_free`` must stay high
  until the block's 512th write.
- A block that does not parse gets ``res`` with ``parse`` and ``keep`` clear and ``plen`` and
  ``slen`` zero, without a build. Its ``lit`` and ``seq`` count the bytes classified before the parse
  failed and have no further meaning.
- ``res`` of a parsing block carries ``plen`` and ``slen`` also when ``keep`` is clear.

Cycle counts
~~~~~~~~~~~~

Fill time is counted from the ``blk`` transfer to the last histogram update, with ``fill`` always
valid. Build time is counted from the start of the build to the release of the histograms. The
table writes and ``res`` follow, taking 514 cycles more when ``tab_free`` and ``res_ready`` are
high. Figures are from the unit testbench.

================================== ======== ============= =========================================
Block                              Bytes    Fill cycles   Build cycles
================================== ======== ============= =========================================
2:1 generator, compressed          32,936   2,088         1,052
2:1 generator, compressed          33,392   2,107         1,052
LZ4 text                           50,877   3,388         1,052
one 65,000-byte literal run        65,256   4,089         1,052
sequences of 3 or 4 bytes          20,985   2,251         1,052
runs of 255 in both lengths        39,940   2,632         1,052
raw text                           19,999   1,258         580
raw, 256 symbols, 11-bit limit     53,564   3,356         1,243
raw zeros                          10,000   633           527 (one symbol and an empty class)
1-byte block                       1        9             527
block that does not parse          4,219    272           1
================================== ======== ============= =========================================

The build of two classes of 256 symbols each takes 1,052 cycles when no length exceeds 11, and the
passes of the length limit add to that. The longest build seen in the unit cases is 1,272 cycles. The load, the merge, the depth pass and the walk take about 256 cycles each. A class of
fewer symbols merges and assigns depths in fewer cycles, but the build waits for the slower class.

Requirements
~~~~~~~~~~~~

- REQ-HFC-101: every block taken on ``blk`` gets exactly one ``res``, in order. ``parse`` is set
  exactly when the block is raw or its payload parses as LZ4.
- REQ-HFC-102: for a parsing block, ``lit`` and ``seq`` are L_total and S_total, and ``slen`` and
  ``plen`` are the stream lengths and archive payload length that the codes of the archive format
  give.
- REQ-HFC-103: ``keep`` is set exactly when the block parses and ``plen`` + 512 is at most the
  block length. A kept block gets 512 table writes, class 0 symbols 0 to 255 then class 1, each in
  a cycle after ``tab_free`` was high, all before its ``res``. Any other block gets none.
- REQ-HFC-104: the fill of 2:1 blocks runs at 15.75 bytes per cycle or more, and the build of any
  block releases the histograms within 1,500 cycles of its start.

en_hfc_class
------------

en_hfc_class classifies a source form of LANES bytes per step (16 in en_hfc_code and in the
encoder) by the parse of the archive format. LANES must be a multiple of 4 and at most 16.

============ ===== ============================================================================
Port         Dir   Fields
============ ===== ============================================================================
st           in    valid/ready, raw, len[16:0]: a block starts
in           in    valid/ready, data[LANES*8-1:0], bytes[CNT_W-1:0]; LANES bytes except on the
                   block's last step
out          out   valid/ready, data, bytes, seq[LANES-1:0] (1 for a sequence byte), last,
                   parse (with last: the payload parses, always 1 for raw)
============ ===== ============================================================================

CNT_W is $clog2(LANES + 1). ``st`` is taken when the previous block's last step has left the
input stages, and the output of that step may still wait on ``out_ready``.

The input passes through a skid register (en_pipe), so ``in_ready`` is a register output. A step
is then loaded into one of two slots, while the parse works on the other. On loading, every lane
gets two decode entries, each giving the cursor after an element that starts at the lane. The
first is for a token at the lane, decoded with its literal length byte when that byte is in the
step and is not 255. The second is for a run of match length bytes from the lane, up to and
including the token after it. A lane also keeps the first lane at or after it that is not 255 and
the cursor after a single literal length byte at the lane. Each entry is stored as well in one-hot
form, as the lane of the step its cursor points to and the sequence bytes that a lookup at the lane
marks, from the two offset bytes in front of the lane to the end of the element. The lane is left
empty when the cursor leaves the step or stops at a literal length byte.

The parse cursor holds the position of the next token relative to the step, the number of offset
bytes in front of it, whether match length bytes come first, and the literal length so far. In one
cycle the cursor makes up to four hops, each a lookup of one decode entry at the cursor, so one
sequence takes one hop. The first hop starts from the cursor registers and takes any element. A
literal length byte that opens a step is taken there. A run of literal length bytes that holds a
255 takes a cycle of its own, and its literals one more. The three later hops follow only tokens
and match length runs inside the step. They carry the cursor as two one-hot vectors of lanes, one
for token and one for match lookups, so each hop is an and-or over the lanes of the stored one-hot
entries, and the cursor of the next cycle is the binary entry of the last hop taken. Because a
literal length byte moves the cursor by 18 bytes or more, no later hop follows it within the
step. Positions inside the hop chain are kept to LANE_W + 2 bits and saturate. A step leaves
when the cursor has passed its last byte, so a step with more than four sequences takes a second
cycle. The output fields load whenever the output register is free, and only ``out_valid`` waits
on the parse.

The parse succeeds when the block's last step leaves with its literal run ending exactly at the
step's end, that is with the cursor two offset bytes past it.

- REQ-HFC-110: ``out_seq`` marks exactly the sequence bytes of the parse in the archive format,
  for LANES = 8 and 16, a raw block has no sequence byte, and ``out_parse`` is valid with
  ``out_last``.

en_hfc_hist
-----------

en_hfc_hist counts the 16-lane output of en_hfc_class in 8 literal histograms of 14-bit counters
and 4 sequence histograms of 15-bit counters, all in flops. It has no ready, and ``clear`` resets
every counter in one cycle at the start of a block.

============ ===== ============================================================================
Port         Dir   Fields
============ ===== ============================================================================
clear        in    zero every counter and total
in           in    valid, data[127:0], bytes[4:0], seq[15:0], last, from en_hfc_class
done         out   pulse after the block's last step is counted
lit_total    out   [16:0] literals of the block
seq_total    out   [16:0] sequence bytes of the block
rot          in    rotate every histogram by one symbol
head         out   [179:0] count of the head symbol of stream i in bits 15i+14:15i
============ ===== ============================================================================

The update takes three stages. The first compacts the literals and the sequence bytes of a step
in source order. The second assigns them to stream slots with the running totals, so literal
rank r of the step goes to stream (L + r) mod 8 in slot r / 8, and sequence rank r to stream
8 + (S + r) mod 4 in slot r / 4. The third adds each slot's symbol into its stream's counters,
so a literal counter takes up to 2 and a sequence counter up to 4 per cycle. ``done`` follows the
last step by four cycles.

The histograms are read by rotation. After x rotations ``head`` holds the counts of symbol x, and
256 rotations bring every counter back to its place.

- REQ-HFC-120: literal i of a block is counted in stream i mod 8 and sequence byte j in stream
  8 + j mod 4, and no count of an earlier block remains.

en_hfc_build
------------

en_hfc_build runs the code construction of the archive format for both classes side by side, one
en_hfc_build_code per class, then sums the stream lengths and decides the form.

============ ===== ============================================================================
Port         Dir   Fields
============ ===== ============================================================================
start        in    valid/ready, parse, len[16:0], lit[16:0], seq[16:0]
hist         out   rot, done (the histograms are released), and head[179:0] in
tab          out   as ``tab`` of en_hfc_code, with tab_free in
res          out   as ``res`` of en_hfc_code
============ ===== ============================================================================

The build goes through these phases:

1. Load. The histograms rotate 256 times and the class count of each symbol, the sum over the
   class's streams, is shifted into a flop array. The rank of each symbol in the order of step 2
   is found by broadcast. The new symbol is compared with every loaded one, each loaded symbol of
   a count at least as high moves one place up, and the new symbol's rank is the number of loaded
   symbols of a lower count. Symbols of count 0 get no rank.
2. Merge. One join per cycle takes the two lightest heads of the leaf queue and the node queue.
   The leaf weights two and three places ahead are looked up by rank, and the node weights come
   from a flop array with the node of the current join bypassed. Each node keeps its parent and
   its number of leaf children.
3. Depths. A backward pass from the root gives each node its depth, and bits[d] gathers the leaf
   children of the nodes at depth d - 1.
4. Limit. The loop of step 4 runs on bits[]. Several of its passes are taken in one cycle, either
   all passes whose donor lies two levels below the level, or the climb of the donor up to there,
   one level per pass, with the up to two passes that follow the climb. The result is that of the
   passes one at a time. The longest limit seen in a search over deep histograms takes about 230
   cycles.
5. Codes. The count of lengths up to each length and the first codeword of each length are built
   in 11 cycles.
6. Walk. The symbol arrays and the histograms rotate once more. The length of each symbol follows
   from its rank and the counts of step 5, and each stream adds count times length. The stream
   lengths and ``plen`` follow in 13 cycles, and ``done`` releases the histograms.
7. Tables. When the block is kept, the arrays rotate once per write, class 0 and then class 1,
   and each length's codeword counter gives the code and counts up.

A class of no symbol gets lengths 0, and a class of one symbol gets length 1 and code 0, without
steps 2 to 4.

- REQ-HFC-130: the code lengths of each class are those of steps 1 to 5 of the archive format,
  ties included, and no length exceeds 11.
- REQ-HFC-131: the codewords are those of step 6, and the lengths of a class of two or more
  symbols sum to 2048 in units of 2^(11 - length).
