en_hfd
======

en_hfd stands in en_get between the de-striped object stream and its two users, the block parser
of a GET and the ``mobj`` stream of a MIGRATE. In an object that it is told to decode it turns
every archive block back into the header and source form it was made from, as the archive format
document defines, and passes every other block unchanged. Objects that it is not told to decode
pass through word by word. Requirements are numbered ``REQ-HFD-nnn``.

Ports
-----

=========== ===== ==============================================================================
Port        Dir   Fields
=========== ===== ==============================================================================
in          in    valid/ready, data[255:0], bytes[5:0], last, decode, user[USER_W-1:0]
out         out   valid/ready, data[255:0], bytes[5:0], last, user[USER_W-1:0], bad, rej[3:0]
busy        out   [2:0] fill, decode, output in progress, read in ARC_BUSY
=========== ===== ==============================================================================

``data`` is low byte first and ``bytes`` counts the valid bytes (1 to 32) from lane 0. ``decode``
and ``user`` are sampled with an object's first word. ``user`` is repeated on every output word of
that object, so en_get can carry the job and destination of the object through the unit.

``bad`` and ``rej`` are valid on the final output word of each block: ``bad`` marks a rejected
block and ``rej`` gives its kind (``EN_HFD_REJ_*``, 0 for a block that was not rejected). On other
words both are 0. A word never holds bytes of two blocks of which one is bad.

Structure
---------

================ ==============================================================================
Module           Contents
================ ==============================================================================
en_hfd           input and output slices, block buffers, block records, output order, replay
                 of blocks that leave unchanged, header of decoded blocks, output packer
en_hfd_frame     object and block framing, pass-through words, fill of the block buffers
en_hfd_desc      descriptor read, kinds 1, 2 and 6, load of the code lengths, stream offsets
en_hfd_read      12 stream readers sharing the port of a block buffer
en_hfd_dec       en_hfd_table and the 12 en_hfd_sym decoders
en_hfd_table     decode tables of both classes from the code lengths, two banks, and the code
                 checks (kinds 3 to 5)
en_hfd_sym       one symbol decoder, one symbol per cycle (12 instances)
en_hfd_rebuild   source form in order from the sequence and literal symbols, parse check, CRC
================ ==============================================================================

Framing and pass-through
~~~~~~~~~~~~~~~~~~~~~~~~

Every input word passes an input slice and is then held by en_hfd_frame, which takes one piece of
it per cycle. An object with ``decode`` 0 is not framed. Each word leaves as it came, one word per
cycle, four cycles after it was accepted.

In an object with ``decode`` 1 the first header starts at the object's first byte and each next
header follows the previous payload. A header can lie anywhere in a word and can span two words.
en_hfd_frame sorts each complete header as follows.

================================================== ==============================================
Header                                             Handling
================================================== ==============================================
stored length 0 or over 65536, or archive and raw  header and the rest of the object pass
both set                                           unchanged
archive set, raw clear                             archive block, payload into a block buffer
any other                                          header and payload pass unchanged
================================================== ==============================================

A passing header leaves in a word of its own, and payload words are cut at the block's end, so a
word that holds a header boundary takes two or three cycles. A passing word is only emitted when
every older archive block has left the unit, which keeps the blocks of an object in order.

An object can end inside a block. The bytes of that partial block leave unchanged with ``bad`` 0,
and the object's final word carries ``last``. An archive header that ends its object is passed as
it is, and the buffered bytes of an archive block cut short are replayed from the buffer.

Archive blocks
~~~~~~~~~~~~~~

The payload of an archive block is packed by an en_pack into one of two block buffers, from
address 0, one word per cycle. Each buffer is an en_ram_sp of 2,048 x 256 bits (8
fakeram7_256x256 macros, 16 in the unit). The header, the ``user`` of the object and whether the
block ends its object are kept in a record of the buffer. Blocks take the two buffers in turn. While
one block is checked, decoded or replayed, the next one fills the other buffer. A third archive
block waits at its header until a buffer is free.

A buffer has one port, used by one module at a time: the fill, then the descriptor read, then the
stream readers or the replay. The unit then treats the block as follows.

===================================== ============================================ ============
Block                                 Output                                       bad, rej
===================================== ============================================ ============
decodes without failure               new header, n bytes of source form            0, 0
kind 1 to 6                           unchanged, replayed from the buffer           1, kind
stream length and count disagree      new header, n zero bytes                      1, 7 or 8
kind 7 to 10 while decoding           new header, n bytes, zero after the failure   1, kind
partial (object ends in the payload)  unchanged, replayed from the buffer           0, 0
===================================== ============================================ ============

The new header has archive clear, raw equal to bit 0 of the form byte, stored length n and the
CRC field of the archive header.

Descriptor checks
~~~~~~~~~~~~~~~~~

en_hfd_desc handles the filled blocks in order. It reads buffer words 0 to 9, keeps bytes 0 to 39,
and sends bytes 40 to 295 to en_hfd_dec as the 8 load words, with L_total and S_total cut to 17
bits. It then waits for ``chk_valid`` and, in 12 further cycles, adds up the stream lengths and
forms the offset of each stream, 296 plus the lengths of the streams before it. The checks of
kinds 1, 2 and 6 follow the archive format document. The reported kind is the lowest of kinds 1
and 2, the table's kind 3, 4 or 5, and kind 6.

A stored length below 296 gives kind 6 alone, because the descriptor is then incomplete and its
fields are not taken as kinds 1 to 5. Every complete block is loaded, whatever its kind, and started
with ``st_drop`` set when it is rejected, so that the banks of en_hfd_dec stay in load order. A
partial block is neither loaded nor started.

A decoder expects no word when its stream has no symbol, and at least one word otherwise. The
descriptor check therefore compares every stream length with its symbol count. A stream of length
0 with symbols is kind 7, a stream with bytes and no symbol is kind 8, and 7 is reported when both
occur. Such a block is released with ``st_drop`` and comes out as the new header and n zero bytes.

Stream readers
~~~~~~~~~~~~~~

en_hfd_read feeds the 12 decoders from the buffer of the block being decoded. Each reader holds the
line of its next byte and the line after it (2 x 32 bytes), a fetch address and the count of bytes
left. An en_arb_rr grants the buffer port, one line read per cycle, to a reader that has a free line
and no read in flight. A reader hands its decoder one word of up to 4 bytes per cycle, the first
stream byte in bits 31:24. Every stream is read to its end, also after a failure, because the
decoders take their words up to ``sin_last``.

Rebuild of the source form
~~~~~~~~~~~~~~~~~~~~~~~~~~

en_hfd_rebuild starts with n, the form bit, the CRC, L_total and S_total of the block. Literal i is
taken from decoder i mod 8 and sequence byte j from decoder 8 + (j mod 4). In each cycle the rebuild
looks at the next 8 literals and the next 4 sequence bytes, as far as their decoders offer them, and
takes one step of the parse of the archive format document.

A step of an LZ4 form emits up to 12 bytes in source order: the end of the current literal run,
the two offset bytes with a match length extension byte, the next token with its literal length
extension byte, and the first literals of the next run, up to 8 literals in all. A run longer than
the literals at hand takes further steps of up to 8 literals. Extension bytes of 255 are taken up
to 4 per step. A raw form takes up to 8 literals per step. Since one step crosses at most one
sequence, a step is bounded by the 4 sequence decoders as much as by the 8 literal decoders.

The parse fails (kind 9) as soon as one of these holds:

- a token, extension or offset byte would lie at or beyond position n,
- a literal run would end beyond n, or the parse reaches n other than at the end of a run,
- a run needs more literals than L_total, or a sequence byte is needed after S_total,
- at position n fewer than L_total literals or S_total sequence bytes were taken,
- the decoders have finished while a symbol is still needed.

The failure point is the start of the failing step. The bytes before it go out, including a literal
run that ends in the failing step. The block is then filled with zero bytes, 12 per cycle, to n
bytes, and ``flush`` is pulsed unless the decoders have already finished. When the decoders have
finished with kind 7 or 8 while a symbol was still needed, that kind is reported instead of 9.

Each step's bytes go through an en_crc32c_32 and into an en_pack that forms 32-byte words. The last
bytes of a block are held until the decoders have answered with ``dec_valid`` and the CRC of all n
bytes is complete. The block's kind is then, in this order of precedence: the failure of the parse,
the decoders' kind (7 or 8), and kind 10 when the CRC32C of the n bytes differs from the
descriptor's.

Output
~~~~~~

An output slice takes words from three sources: passing words, the packer of decoded blocks, and
the replay of blocks that leave unchanged. Only one block is output at a time, in object order.

====================== ===================================================================
Source                 Words
====================== ===================================================================
object with decode 0   the input words
passing block          its header in a word of 8 bytes, then the input words cut at the
                       block's end
decoded block          32 bytes per word from the new header on, the last word holds the rest
replayed block         its header in a word of 8 bytes, then 32 bytes per word, the last word
                       holds the rest
====================== ===================================================================

``bad`` and ``rej`` are set on the last word of a block only, and a bad block never shares a word
with another block. ``busy`` has three bits: bit 0 while a block fills a buffer, bit 1 while a block
is decoded or rebuilt, and bit 2 while a word is held for the output or a block is output.

Rates and cycle bound
~~~~~~~~~~~~~~~~~~~~~

====================================== =============================================================
Path                                   Figure
====================================== =============================================================
object with decode 0                   32 bytes per cycle, 4 cycles from input to output
passing block                          one input word per cycle, and one cycle per header
fill of a block buffer                 32 bytes per cycle
descriptor read and load               about 30 cycles, then the table check of en_hfd_dec and
                                       13 cycles of offsets, while the previous block decodes
decoded 2:1 blocks of 64 KiB           8.5 bytes of source form per cycle over 7 blocks, output
                                       ready (8.47 measured)
====================================== =============================================================

Every archive block leaves the unit within B cycles after its last payload byte entered, when the
output is always ready and no older block is in the unit:

   B = 2,000 + s / 4 + n / 2

Here s is the stored length of the archive header and n the number of bytes that follow the new
header (0 for a block that leaves unchanged). The constant covers the descriptor read, the table
build and the pipeline. The term n / 2 covers a rebuild of 2 or more bytes per cycle, which holds
for any source form, including dense sequence bytes and long chains of extension bytes. The term
s / 4 covers the decoders taking the words of one long stream at 4 bytes per cycle after a
failure. The bound holds for any payload under an archive header, valid or not.

Use in en_get
~~~~~~~~~~~~~

================================= ======== ===============================================
Call                              decode   Outcome
================================= ======== ===============================================
GET                               1        archive blocks decoded, a bad block completes the
                                           job DATA_CORRUPT
MIGRATE to an LZ4 tier            1        archive blocks decoded, a bad block completes the
                                           job DATA_CORRUPT
MIGRATE to an archive tier        0        blocks pass to en_hfc unchanged
PUT, SCRUB                        -        not through en_hfd
================================= ======== ===============================================

Requirements of en_hfd
~~~~~~~~~~~~~~~~~~~~~~

- REQ-HFD-001: a word of an object with ``decode`` 0 leaves with data, bytes and last unchanged,
  four cycles after it was accepted, and the unit takes one such word per cycle while
  ``out_ready`` is high.
- REQ-HFD-002: every output word of an object carries the ``user`` of its first input word, and no
  word holds bytes of two objects.
- REQ-HFD-003: in an object with ``decode`` 1, a block whose header does not have archive set and
  raw clear leaves with header and payload unchanged, after every older block of the object.
- REQ-HFD-004: a header with a stored length of 0 or over 65536, or with archive and raw set, and
  the rest of its object leave unchanged with ``bad`` 0.
- REQ-HFD-005: the bytes of a block cut short by the object's end leave unchanged with ``bad`` 0,
  and the object's final word carries ``last``.
- REQ-HFD-006: an archive block for which kind 1 to 6 holds leaves unchanged, header and payload,
  with ``bad`` set and ``rej`` the lowest such kind, and a stored length below 296 gives kind 6.
- REQ-HFD-007: an archive block that decodes leaves as a header with archive clear, raw equal to
  the form bit, stored length n and the archive header's CRC field, followed by the n bytes of the
  source form, with ``bad`` 0.
- REQ-HFD-008: an archive block that fails while it is decoded leaves as that header followed by
  exactly n bytes with ``bad`` set and ``rej`` 9 for a parse failure, else the decoders' 7 or 8,
  else 10 for a CRC mismatch.
- REQ-HFD-009: an archive block with a stream of length 0 and symbols, or a stream with bytes and
  no symbol, is not decoded and leaves as the header of REQ-HFD-007 followed by n zero bytes with
  ``rej`` 7, or 8 when only the second holds.
- REQ-HFD-010: ``bad`` and ``rej`` are non-zero only on the last word of a block, and a bad block
  shares no word with another block.
- REQ-HFD-011: every archive block leaves within the cycle bound B of this document after its last
  payload byte entered, whatever its payload.
- REQ-HFD-012: 2:1 archive blocks of 64 KiB leave at 8 or more bytes of source form per cycle, over
  several blocks with the output always ready.
- REQ-HFD-013: the code lengths of the next block are loaded while the current block decodes.

Ports of en_hfd_dec
~~~~~~~~~~~~~~~~~~~

en_hfd_dec holds en_hfd_table and the 12 en_hfd_sym decoders, 8 for the literal streams 0 to 7 and
4 for the sequence streams 8 to 11. en_hfd connects it with these ports.

================ ===== ======= ==========================================================================
Port             Dir   Width   Description
================ ===== ======= ==========================================================================
clk              in    1
rst_n            in    1
ld_valid         in    1       code lengths of one block, 8 words
ld_ready         out   1       low while both banks hold blocks that are not released
ld_data          in    256     words 0 to 3 hold the literal code and 4 to 7 the sequence code, with the
                               length of symbol 64(w mod 4) + i in bits 4i+3:4i of word w
ld_last          in    1       set on word 7
ld_lit_total     in    17      L_total, sampled with word 0
ld_seq_total     in    17      S_total, sampled with word 0
chk_valid        out   1       one-cycle pulse after each load
chk_rej          out   4       0, or the lowest of kinds 3, 4 and 5 that holds for the loaded block
st_valid         in    1       start of the oldest loaded block
st_ready         out   1
st_drop          in    1       1 releases the block without decoding it
sin_valid        in    12      stream words, stream s on bit s
sin_ready        out   12
sin_data         in    384     stream s in bits 32s+31:32s, its first byte in bits 32s+31:32s+24
sin_bytes        in    36      stream s in bits 3s+2:3s, 1 to 4, below 4 only with sin_last
sin_last         in    12      last word of the stream
lit_valid        out   8       literal symbols, stream s on bit s
lit_ready        in    8
lit_sym          out   64      stream s in bits 8s+7:8s
seq_valid        out   4       sequence symbols, stream 8 + s on bit s
seq_ready        in    4
seq_sym          out   32      stream 8 + s in bits 8s+7:8s
flush            in    1       pulse, the rebuild of the current block has failed
dec_valid        out   1       one-cycle pulse per started block
dec_rej          out   4       0, 7 (SHORT) or 8 (LEFTOVER), don't care after flush
================ ===== ======= ==========================================================================

A load goes into the idle one of the two table banks, and every start takes the oldest loaded bank
in load order. A started block is decoded when ``st_drop`` is 0 and released at once when it is 1,
which en_hfd uses for a block rejected by kinds 1 to 6. ``st_ready`` is high when the oldest bank
is built and no block is decoding.

Literal stream s holds (L_total + 7 - s) >> 3 symbols and sequence stream 8 + s holds
(S_total + 3 - s) >> 2. Each decoder emits exactly that many symbols and takes its stream's words
up to ``sin_last``, also after a failure, so the stream readers never stall. A stream of length 0
gets no word. The decoder of a stream with a symbol count of 0 therefore expects no word, and the
decoder of a stream with symbols expects at least one. A block whose stream lengths break this
(a stream of length 0 with symbols is SHORT, a stream with bytes and no symbol is LEFTOVER) must be
found by en_hfd from the descriptor and released with ``st_drop``.

``flush`` makes the decoders of the current block drop every pending symbol and the rest of their
words, after which they finish. ``dec_valid`` is pulsed once every decoder has finished and taken
its stream's last word.

Decode tables
~~~~~~~~~~~~~

en_hfd_table keeps the code lengths of the block being built in one length store of 8 words, and
two banks of decode tables. A bank holds for each class and each length l = 1 to 11 the left-aligned
limit, (first codeword + count) << (11 - l) in 12 bits, and the base, first position - first codeword
modulo 256. It also holds the symbols of the class sorted by length and value in 256 entries of 8
bits, and the totals of the block. All of it is in flops. The two classes are built side by side by
two instances of en_hfd_table_class.

After the last length word the build runs in four steps, one symbol or one length per cycle. The
length of a symbol is read from the store one cycle before it is counted or placed.

====== ======== ==========================================================================
Step   Cycles   Work
====== ======== ==========================================================================
count  257      histogram of the lengths, symbol count, Kraft sum of lengths 1 to 11
check  2        kinds 3, 4 and 5 of both classes, ``chk_valid`` with the lowest
prefix 11       first codeword, limit, base and first position of each length
place  257      each symbol with a length of 1 to 11 written at the next position of its length
====== ======== ==========================================================================

``chk_valid`` follows the last length word by 259 cycles and the bank is ready to decode 527
cycles after it. ``ld_ready`` stays low during the build. The next block's table is therefore built
while the current block decodes, and a block of 64 KiB takes about 3,100 cycles to decode.

Symbol decoders
~~~~~~~~~~~~~~~

Every en_hfd_sym holds its stream's bits in a ring of two 32-bit words, with a bit pointer and a
count of bits held. The decoding loop closes in one cycle. The 11 bits at the pointer are compared
with the 11 limits of the class, the shortest length whose limit is above them is the code length,
and the pointer moves on by that length. The table position, base plus the codeword, is formed for
every length in parallel with the compare and selected by the length. The symbol is read from the
sorted table one cycle later and passes a 4-entry FIFO to the output. The loop takes one of 4
credits for every symbol and gets it back when the symbol leaves, so the FIFO never overflows and a
ready output sees one symbol per cycle.

A word is taken when the ring holds 32 bits or fewer, so a stream that is delivered at one word per
cycle keeps its decoder at one symbol per cycle. The loop decodes while the ring holds 11 bits or
more. After the stream's last word it also decodes with fewer bits, which are then padded with
zeros. A length above the bits held or 11 bits above the last limit (no codeword, as a 1 in a
one-symbol class) is SHORT.

A decoder that has found SHORT emits the value 0 for each of its remaining symbols. The rebuild
then still gets the full count of every stream and can output n bytes. After its last symbol, a
decoder takes the rest of its stream. A further word, 8 or more bits held, or a 1 among the bits
held is LEFTOVER. A decoder with a symbol count of 0 takes no word and finishes at once.

``flush`` stops symbol decoding in every busy decoder from the next cycle, and is ignored while no
block decodes. The symbols in flight
are dropped, and the remaining words of the stream are taken and dropped. ``dec_rej`` is SHORT
when a stream is SHORT, else LEFTOVER when one is LEFTOVER, else 0.

Requirements of en_hfd_dec
~~~~~~~~~~~~~~~~~~~~~~~~~~

- REQ-HFD-100: every load is answered by one ``chk_valid`` 259 cycles after its last word, with
  ``chk_rej`` 0 or the lowest of kinds 3, 4 and 5 that holds for either class.
- REQ-HFD-101: a load goes into the idle bank, ``ld_ready`` is low while both banks hold blocks
  that are not released, and every start takes the oldest bank. ``st_ready`` is high only while no
  block decodes and the oldest bank is built, at most 527 cycles after its last length word.
- REQ-HFD-102: each decoder emits exactly its stream's count of symbols, and a stream that decodes
  gives the symbols of its codewords in stream order.
- REQ-HFD-103: a stream that ends before its last symbol, or holds a pattern that is no codeword,
  gives its decoded symbols followed by zeros up to its count, and the block ends with SHORT.
- REQ-HFD-104: a stream with 8 or more bits after its last symbol, or a padding bit of 1, ends the
  block with LEFTOVER unless another stream is SHORT.
- REQ-HFD-105: every word of every stream up to ``sin_last`` is taken before ``dec_valid``, also
  after SHORT, LEFTOVER or ``flush``.
- REQ-HFD-106: from the cycle after ``flush`` no symbol of the block is offered, and the block
  ends with ``dec_valid``.
- REQ-HFD-107: with its output ready and its words delivered, each decoder emits one symbol per
  cycle (at least 0.99 per cycle over a 2:1 block of 64 KiB).
- REQ-HFD-108: the table of the next block is loaded and built while the current block decodes.
- REQ-HFD-109: ``dec_valid`` is pulsed once for each block started with ``st_drop`` 0, after all 12
  decoders finished, and never for a block released with ``st_drop`` 1.
