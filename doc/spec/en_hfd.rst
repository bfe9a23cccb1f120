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
busy        out   [2:0] fill, decode, output in progress (for counters)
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
en_hfd           object and block framing, pass-through, two block buffers, descriptor
                 checks, stream readers, rebuild of the source form, CRC, output
en_hfd_table     decode tables of both classes from the code lengths, two banks, and the code
                 checks (kinds 3 to 5)
en_hfd_sym       one symbol decoder, one symbol per cycle (12 instances)
en_hfd_rebuild   source form in order from the sequence and literal symbols, parse check
================ ==============================================================================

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
