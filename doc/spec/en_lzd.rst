en_lzd, LZ4 block decompressor
==============================

en_lzd decodes one LZ4 block (the LZ4 block format, no frame) of up to 64 KiB at a time. Its output
is written into a 64 KiB history of its own and drains from there on ``ldout``, as early as it is
produced. Two instances sit in en_top beside en_get, which dispatches the blocks of a GET and keeps
their order. Requirements REQ-LZD-001 to REQ-LZD-004 are in the calls specification, section
"Decompressor". The unit requirements below start at REQ-LZD-010.

Interfaces
----------

All three streams use the valid/ready handshake of the common library specification. Byte 0 of a
word is bits 7:0.

=============== ===== ===== ======================================================================
Port            Dir   Width Description
=============== ===== ===== ======================================================================
clk             in    1     clock
rst_n           in    1     asynchronous reset, active low
lblk_valid      in    1     a block is offered
lblk_ready      out   1     the engine is idle and takes the block
lblk_clen       in    17    stored payload bytes, 1 to 65535
lblk_ulen       in    17    uncompressed bytes named by the block header, 1 to 65536
ldin_valid      in    1     payload word
ldin_ready      out   1     the engine takes the payload word
ldin_data       in    256   payload bytes
ldin_bytes      in    6     valid bytes, 32 in every word but the last, which has 1 to 32
ldin_last       in    1     last payload word of the block
ldout_valid     out   1     decoded word
ldout_ready     in    1     the consumer takes the decoded word
ldout_data      out   256   decoded bytes in block order
ldout_bytes     out   6     valid bytes, 32 in every word but the last, which has 0 to 32
ldout_last      out   1     last word of the block, exactly one per block
ldout_err       out   3     with ``ldout_last``, the block status (``EN_LZD_OK`` or an error code)
=============== ===== ===== ======================================================================

Protocol
~~~~~~~~

A block is one lblk transfer followed by exactly ceil(clen / 32) ldin words, with ``ldin_last`` on
the final one. ``ldin_ready`` stays low until the block's lblk transfer has taken place, so payload
words that are offered early simply wait. The payload of the next block is not taken before its own
lblk transfer.

``lblk_ready`` is high once the previous block has been decoded, its payload taken up to
``ldin_last``, and its drain has either ended or sent at least eight words. The next block can
therefore start while the words of the previous one still leave, and its words follow them on ldout
in block order. At most two blocks are open at a time. A block whose words are held back by
``ldout_ready`` from its first word on keeps the next one waiting, so a held block never slows the
block before it. ``lblk_ready`` is low while ``rst_n`` is asserted and may be high in the first
cycle after reset. A reset abandons every open block.

Decoded bytes drain on ldout whenever ``ldout_ready`` allows. While ``ldout_ready`` is low the
engine keeps decoding into its history, which holds the whole block. Every ldout word but the last
carries 32 bytes. When the block decodes without error, the last word carries the final 1 to 32
bytes and ``ldout_err`` is ``EN_LZD_OK``, so the words carry exactly ulen bytes in total. Unused
bytes of a word are undefined.

Errors
~~~~~~

The error codes are those of the architecture document, section "Read path", and are defined in
``en_defs.vh``. After an error, the engine takes and drops the rest of the payload up to
``ldin_last``, ends the block with one ldout word that has ``ldout_last`` set and carries the error
code, and is then ready for the next block. The words before it hold an undefined number of bytes,
at most ulen, of undefined value, and the last word of a failed block carries no bytes.

The payload is decoded as a list of sequences. Each has a token, literal length bytes when the high
nibble is 15, the literals, and, unless the payload ends right after the literals, a two-byte offset
(low byte first) and match length bytes when the low nibble is 15. With o the number of bytes
produced before a sequence, LL its literal count and ML its match length (low nibble plus 4, plus
the length bytes), the first of these checks that fails gives the block's code:

1. ``INPUT_SHORT`` when the payload ends at the token or inside the literal length bytes.
2. ``OUTPUT_LONG`` when o + LL > ulen.
3. ``INPUT_SHORT`` when the literals run past the end of the payload.
4. When the payload ends right after the literals, the block ends with ``OK`` if o + LL = ulen and
   with ``OUTPUT_SHORT`` otherwise.
5. ``INPUT_SHORT`` when the payload ends inside the offset or the match length bytes.
6. ``OFFSET_ZERO`` when the offset is 0.
7. ``OFFSET_FAR`` when the offset is larger than o + LL.
8. ``OUTPUT_LONG`` when o + LL + ML > ulen.

Sequences are checked in payload order, and the first failing sequence sets the code. Note that a
payload that ends right after a match gives ``INPUT_SHORT``, because the final sequence is missing.
The LZ4 end-of-block rules (the last five bytes are literals, the last match starts at least 12
bytes before the end) are not checked.

Design
------

The engine is a chain of six parts. Each part runs on its own handshake or queue, so a stall in one
part delays the others without reordering anything.

============ =====================================================================================
Part         Work
============ =====================================================================================
en_lzd_in    Input ring of 16 payload words in flops. Serves the parser 64 bytes from its position
             and the literal extractor two words, and drops the payload after an error.
en_lzd_parse Walks the tokens, decodes the lengths and offsets, checks them and pushes literal and
             match segments into the segment queue and literal runs into the run queue.
en_lzd_lit   Copies the literal runs out of the input ring into a literal ring of 256 bytes, so
             the literals of the block form one contiguous stream.
en_lzd_plan  Holds the segment queue (16 entries) and cuts the segments into passes. A pass fills
             part or all of one 16-byte lane of the output.
en_lzd_sel   Two stages that find the source of every byte of a pass and the history rows it reads.
en_lzd_hist  The history, the recent rows, the copy reads, the row writes and the drain.
============ =====================================================================================

Parser
~~~~~~

The parser keeps the payload position of the next field, the bytes still in the payload (clen less
the position), the bytes produced so far and the bytes still allowed (ulen less those produced).
In its steady state it stands at the offset of a match whose token has been read. In one cycle it
reads the offset and match length of that match and the token of the next sequence with its first
literal length byte, and pushes the match segment and the next literal segment. The position then
moves past those literals to the next offset. At the start of a block only the first token is read.

In the same cycle the parser also takes the sequence after that, when none of its checks can fail:
both literal counts and the second match length fit in their nibbles, the second offset is not zero
and at most the bytes produced before the cycle, at least 128 bytes of ulen and 64 bytes of payload
remain, and the 22 bytes from the position are in the ring. Such a cycle pushes four segments and
one run entry holding both literal runs. Every other sequence takes one cycle.

The parser decodes from a window register of 22 bytes. In every cycle the window is loaded from the
64 bytes that the input ring shows at the current position, shifted by the step that the position
takes in that cycle, so the ring select stays outside the position loop. A step of more than 42
bytes (a literal run of about 40 bytes or more) leaves the window empty, and the parser waits one
cycle for it. Because the window was read a cycle earlier, a byte counts as present only when its
word was in the ring in that cycle.

Length byte runs of 255 are read one byte per cycle. A literal run is pushed in the cycle its length
is known, before the offset behind it has arrived, so a run longer than the rings always drains.

Literal stream
~~~~~~~~~~~~~~

The extractor takes one run entry at a time and copies up to 32 bytes per cycle from the input ring
into the literal ring at its fill point. The two runs of an entry from a two-sequence cycle hold at
most 28 bytes and lie within two input words, so they leave as one chunk. A chunk is issued only while the literal ring has 64
bytes free, so the chunk in flight never overruns the passes that still read the ring.

Passes
~~~~~~

Output positions are grouped in lanes of 16 bytes, lane n holding bytes 16n to 16n + 15. A pass
covers the bytes from the current output position to the end of its lane or to the end of the
segments on hand, whichever comes first. It takes the rest of the head segment and up to two more
segments, at most three pieces and at most two matches. A cycle's pass therefore holds the end of
one sequence and the start, or all, of the next. The end of the block travels as an end segment and
rides on the last pass when it is among the next three segments.

Byte sources
~~~~~~~~~~~~

Every byte of a pass is either a literal, taken from a 64-byte window of the literal ring, or a copy.
The copy pieces of a pass are called M1 and M2 in output order. For a piece that starts at lane byte
j with offset D, the byte at lane byte i has the phase k = i - j when D is 16 or more, and
k = (i - j) mod D otherwise. Its source is the byte at lane position j - D + k. This replicates the
pattern of the last D bytes for any D below 16, offset 1 included, across any lane alignment and
any length. A source before the start of the pass is read from the 16-byte fetch window of the piece,
which starts at output position 16n + j - D. A source inside the pass can only be an earlier byte of
the pass and takes that byte's own source, so M1 resolves to a literal and M2 to a literal or to
M1's source. No byte waits for another byte of the same cycle.

The fetch window of a piece spans one or two rows of 32 bytes. A row at most three rows behind the
pass's own row is read from the recent rows. An older row is read from the macros. When M1 and M2
need two different rows of the same macro, the pass takes two cycles: the first reads M1's rows and
keeps them, the second reads M2's rows.

History
~~~~~~~

The history holds the block in 8 single-port macros of 256 x 256 bits behind en_ram_sp with HOLD=0.
Row r (bytes 32r to 32r + 31) is placed in macro r mod 8 at address r / 8. The last eight rows are
also kept in flops, one recent row per macro, with a flag that says whether the row has been written
to its macro. A pass writes its bytes into the recent row of its lane in the cycle after it issued
its reads. A completed row is then pending until its macro takes it.

Each macro serves one access per cycle, in this order of priority:

1. a copy read of the pass being issued,
2. a drain read,
3. the pending row of that macro.

The drain goes ahead of a row write because a pending row can wait without loss, while the oldest
block of a GET drains at the rate at which its macros are free. The drain moves to another macro with
every row, so a pending row waits at most a cycle for it.

A pass is issued only when the row four rows behind its own is written and its literals are in the
literal ring. All rows older than that are then in the macros, which is what the row choice of the
byte sources assumes. Because consecutive rows sit in different macros, each of the pending rows has
a macro of its own. A stalled pass issues no copy read, so every pending row is written in that cycle.

Drain
~~~~~

The drain sends row after row as 32-byte words through an output queue of four words. A row is sent
when it is complete, the last row of the block only when the block has ended without error and its
payload has been taken. A row among the last eight produced is read from the recent rows, an older
one from its macro when no copy read uses it. While the block is decoding the drain
follows it closely and reads the recent rows. When a decoded block is held back by ``ldout_ready``,
its rows come from the macros, which are then free, and leave one word per cycle.

After an error the drain sends no further rows. Once the payload has been taken up to
``ldin_last``, it sends the last word with no bytes and the error code.

Block overlap
~~~~~~~~~~~~~

When a block ends, its part-filled last row is written to its macro like a full one, so that every
row of the block is in the macros once the pending rows are written. The next block can then start
while the drain still sends the previous one, which it reads from the macros alone. The new block
writes a row into a macro only when the drain of the previous block has passed that row, and it
waits at the row four behind its own as usual. A copy read of the new block that needs the macro of
the previous block's next drain row waits a cycle, so the previous block keeps one word per cycle.
Once its last word is sent, the drain turns to the new block from row 0.

An engine of a GET thus decodes its next block while the older block of the other engine drains,
instead of waiting with a decoded block for its turn on the output.

Hazards
~~~~~~~

================================== =================================================================
Hazard                             Resolution
================================== =================================================================
copy source in the same pass       the source is resolved to the byte's own source in en_lzd_sel
copy source in the previous pass   recent rows are written at the end of the cycle before the
                                   next pass reads them
copy source not yet in a macro     rows up to three behind the pass are read from the recent rows,
                                   and a pass waits while the row four behind is pending
two rows of one macro in a pass    the pass is split over two cycles and the first rows are kept
recent row reused too early        a row is reused only after the row four rows later was issued,
                                   which needs the row written
row of the draining block          the next block starts only with every recent row written, and
overwritten                        writes a row only behind the previous block's drain
copy reads starving row writes     a waiting pass issues no read, and the drain takes a macro for
                                   one cycle per row, so the pending rows are written
literals not yet extracted         a pass waits until its literals are in the literal ring
long literal run                   the run is pushed before its offset is read, so input, literal
                                   ring and passes keep moving
second sequence of a parse cycle   taken only when no check of it can fail, else parsed alone
================================== =================================================================

Rate
~~~~

The rate is ulen divided by the cycles from the lblk transfer to the transfer of the last ldout
word, with payload words offered in every cycle and ``ldout_ready`` high. It is measured per block
by the unit test ``lzd_rate`` on eight 64 KiB blocks of the 2:1 generator, seeds 1 and 2,
compressed by the lz4 library.

=========================== ============== ================================ ======================
Figure                      Target         Measured                         Measured by
=========================== ============== ================================ ======================
output bytes per cycle      at least 13    15.21 to 15.29 (lowest block     ``lzd_rate``
on 2:1 blocks                              15.21)
clock at the slow corner,   480 MHz        met with 12 ps to spare          ``make synth``
unit synthesis estimate     (2,083 ps)     (111,068 cells)                  on the unit
=========================== ============== ================================ ======================

The clock figure is the synthesis estimate of the unit alone, before placement, from
``make synth TOP=en_lzd TOP_F=rtl/en_lzd.f``. Synthesis spends the time that a path does not need
on area, so the figure shows what is left after that trade and not the depth of the logic. By the
same run's estimate, a build for speed would leave some 620 ps. The latest paths run from the
parser's window and counters through its decision to the next window. Next come the planner's paths
from the segment queue, the byte-source stage behind the pass register, and the output queue to
``ldout_data``.

On blocks of minimum-length sequences (``lzd_pairs``) the engine decodes 1.33 sequences per cycle
on its slowest block.

Requirements
------------

- REQ-LZD-010: a block that decodes without error gives exactly its LZ4 decode on ldout, in
  ceil(ulen / 32) words. Every word but the last carries 32 bytes, the last carries the remaining 1
  to 32 bytes, and ``ldout_err`` is ``EN_LZD_OK``.
- REQ-LZD-011: a malformed block ends with the code of the first failing check of the Errors
  section. Its last word carries no bytes, and all its words together carry at most ulen bytes.
- REQ-LZD-012: every payload word of a block up to ``ldin_last`` is taken before the block's last
  ldout word is offered, also after an error.
- REQ-LZD-013: ``lblk_ready`` is low during reset, while a block is being decoded or its payload
  taken, and while two blocks are open. ``ldin_ready`` is low outside the payload of a block whose
  lblk transfer has taken place.
- REQ-LZD-014: ``ldout_valid`` is held until ``ldout_ready``, and the ldout payload is stable
  meanwhile.
- REQ-LZD-015: bubbles on ldin and backpressure on ldout never change the output.
- REQ-LZD-016: with ``ldout_ready`` low the engine takes the whole payload of a 64 KiB block and
  decodes it into its history. Once ``ldout_ready`` is high, the decoded block leaves at one word
  per cycle without a gap.
- REQ-LZD-017: a copy of every offset from 1 to 65535 and every length from 4, at every lane
  alignment, gives the bytes of the LZ4 decode, including copies that read bytes written in the same
  or the previous cycle.
- REQ-LZD-018: literal and match lengths with runs of length bytes of 255 decode exactly.
- REQ-LZD-019: on blocks of sequences with at most one literal and 4-byte matches the engine decodes
  at least one sequence per cycle, from the lblk transfer to the last ldout word.
- REQ-LZD-020: a reset in the middle of a block abandons it. A block offered in the first cycle
  after reset is decoded correctly.
- REQ-LZD-021: a row of the recent rows is reused only after it has been written to its macro, copy
  and drain reads of a macro address only rows already written in the block, and each macro serves
  at most one access per cycle.
- REQ-LZD-022: a block that starts while the previous one drains writes no row of the history that
  the previous block has not yet drained, and the words of both blocks leave in block order.

Verification
------------

The unit testbench is in ``dv/unit/en_lzd`` and its tests in ``dv/unit/en_lzd/tests.txt``. Expected
output comes from the lz4 library and the reference model. The bound checker
``dv/checkers/en_lzd_chk.sv`` asserts the handshakes, the framing of every block, the bounds of the
segment queue and of both rings, the order of the passes, the rows read from the macros and the
drain order.
