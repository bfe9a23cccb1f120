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
pin         in    valid/ready, job[3:0], k[4:0], m[2:0], profile[2:0], unit[1:0], pool[3:0],
                  tier[1:0], policy[5:0], len[31:0], ctime[63:0], rec[63:0], mig, fmt
pout        out   the same fields, to ``wplan`` of en_stripe
obj         in    valid/ready, data[255:0], bytes[5:0], last, job[3:0], clen[31:0]; from en_merge
mobj        in    the same fields; from en_get
sobj        out   the same fields, to ``obj`` of en_stripe for a plan with mig = 0
smobj       out   the same fields, to ``mobj`` of en_stripe for a plan with mig = 1
busy        out   [3:0] fill, code construction, encoding and drain in progress (for counters)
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
en_hfc_class     LZ4 byte classifier of LANES bytes per step (16 in en_hfc_code, 8 in the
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

en_hfc keeps every plan in a two-entry plan queue on its way to ``pout`` and copies the plan's mig
and fmt bits into a four-entry order queue. ``pin_ready`` is low while either queue is full. The
head of the order queue selects the source of the next object (``obj`` for mig = 0, ``mobj`` for
mig = 1) and the output that carries it (``sobj`` or ``smobj``). The head is removed when the last
byte of the object has been framed, and only then is the next object read.

An object with fmt = 0 is passed word by word, unchanged, through a four-word pass queue and a
four-word output queue. An object with fmt = 1 is framed into blocks in a 64-byte window that takes
one input word per cycle and releases one step per cycle: the 8-byte header, or up to 32 bytes of
payload. Every header is sorted into one of three kinds.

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

The drain (en_hfc_drain) follows a ticket queue of eight entries that is written in object byte order. A ticket
is either a pass segment, which moves pass-queue words until the word that ends the segment, or a
block, which takes the next drain command. Drain commands are written in fill order by the
sequencer and tell whether the block comes from a block buffer (unchanged) or from an output
buffer (coded). The drain issues one buffer read per cycle while the output queue has room. The
byte count of the object is kept at the input of the output queue, and ``clen`` is that count on
the object's last word.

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
fmt = 0 word, ``obj`` to ``sobj``           3, one word per cycle, 1 idle cycle between objects
archive or bad-header block, pass segment   one step per cycle (header, then 32-byte words)
fill of a coded candidate                   ceil(n / 32) words at the rate of ``fill_ready``
encoding of a kept block (en_hfc_enc)       ceil(n / 8) + 35, plus packer stops
drain of a coded block                      10 + sum of ceil(slen_s / 32), plus one per empty stream
drain of an unchanged block                 1 + ceil(n / 32)
=========================================== =====================================================

In the steady state of 2:1 blocks the encoder is the limit. A new block buffer is free when the
encoding of the block two places earlier ends, and its fill (about 2,050 cycles at 16 bytes per
cycle) and code construction run during the encoding of the previous block. The drain of a coded
block (about 1,030 words at most) runs during the encoding of the next one.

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
classifier (en_hfc_class with LANES = 8) eight bytes per cycle through a register slice. The
classified steps pass three pipeline stages.

========= ========================================================================================
Stage     Work
========= ========================================================================================
1         code and length of each lane from the active bank, literal and sequence ranks within
          the step, stream of each lane from the running literal (mod 8) and sequence (mod 4)
          counts
2         codes dealt to the streams: at most one to each literal stream and two to each sequence
          stream, the two joined into one field of up to 22 bits
3         12 bit packers, each a 256-bit word filled from its most significant bit and one pending
          full word
========= ========================================================================================

A pending word is written to the stream's next word in the output buffer, one write per cycle,
lowest stream first. Bytes are reversed on the way, so that the first bits of a stream land in
byte lane 0. The pipeline stops for one cycle when a stream that receives codes holds a pending
word and 234 or more bits, because the codes of the step could overflow it. On 2:1 blocks the
streams produce about 0.3 words per cycle, so such stops are rare. After the last step the
packers write their partial words, zero-padded, and the encoder reports done and releases the
table bank.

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

With the fill side at 16 bytes per cycle and 1,500 cycles of code construction plus 512 table
writes, six 2:1 blocks of 32,465 to 34,391 source bytes were encoded in 4,093 to 4,333 cycles each
from start to done, 34 cycles more than one step per 8 bytes. A block of 32,776 bytes therefore
takes about 4,130 cycles (7.9 source bytes per cycle), and blocks followed each other at that
rate. An object with fmt = 0 passed at 32 bytes per cycle.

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
  bank flags, the encoder and the drain. Everything in flight is dropped and nothing of it is emitted
  after the reset. The contents of the buffers and tables are not cleared, and none of them is read
  before it is written again.

Requirements of en_hfc and en_hfc_enc
-------------------------------------

- REQ-HFC-001: every plan taken on ``pin`` leaves on ``pout`` unchanged and in order, and
  ``pin_ready`` is low only while the plan queue (2 entries) or the order queue (4 entries) is
  full.
- REQ-HFC-002: the object of a plan with mig = 0 is read only from ``obj`` and leaves only on
  ``sobj``, that of a plan with mig = 1 only from ``mobj`` and ``smobj``, one object at a time and
  in plan order.
- REQ-HFC-003: an object with fmt = 0 leaves word for word with its data, bytes, last and job
  unchanged, at one word per cycle, with ``sobj_valid`` three cycles after the first word is taken
  on an idle unit.
- REQ-HFC-004: an object with fmt = 1 leaves as the archive format document defines for its blocks,
  headers and aborts (REQ-ARC-040, REQ-ARC-060 to REQ-ARC-062), with ``job`` of its input.
- REQ-HFC-005: every output word holds 1 to 32 bytes of one object, and ``clen`` on the last word
  equals the bytes emitted for the object.
- REQ-HFC-006: a coded block leaves as a header with archive set, raw clear, stored length plen and
  the input CRC32C field, the descriptor with the CRC32C of the source form, and the 12 streams.
- REQ-HFC-007: a block that is not coded leaves after every older block of its object and before
  every younger one.
- REQ-HFC-008: with a classifier that delivers 8 bytes per cycle, the encoder codes a block of n
  source bytes within ceil(n / 8) + 40 cycles of its start plus one cycle per packer stop.
- REQ-HFC-009: table writes go only into the bank that is not loaded, and ``tab_free`` is high
  exactly while that bank is not loaded.
- REQ-HFC-010: every word of the head and stream regions is written once per coded block, and
  every block buffer word of the block is read once.
- REQ-HFC-011: ``busy`` reports fill, code construction, encoding and drain as listed under "Cycle
  counts".
- REQ-HFC-012: the unit holds 32 fakeram7_256x256 macros and no other memory macro.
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
