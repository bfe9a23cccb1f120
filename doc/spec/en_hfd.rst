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
ld_data          in    256     words 0 to 3 the literal code, 4 to 7 the sequence code; in word w the
                               length of symbol 64(w mod 4) + i is in bits 4i+3:4i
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
