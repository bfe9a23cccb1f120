en_lzc, LZ4 block compressor
============================

en_lzc compresses one block of up to 64 KiB at a time into an LZ4 block (the LZ4 block format, no
frame). It takes 8 input bytes per cycle, looks up 8 positions per cycle in a 4,096-entry position
table, reads the block's own history once per cycle and parses matches that run across windows
without stalling. The result is a deterministic function of the block. Input bubbles, output
backpressure, memory conflicts and stalls of the write buffer may delay the output but never change
a byte of it. Four instances sit between en_split and en_merge. Requirements are numbered
``REQ-LZC-nnn``.

Algorithm
---------

This section defines the output exactly. A reference model built from it alone must produce the
same bytes as the RTL for every block.

Positions and windows
~~~~~~~~~~~~~~~~~~~~~

A block B holds N bytes, 1 <= N <= 65536, at positions 0 to N - 1. Window w holds positions 8w to
8w + 7, for w = 0 to ceil(N / 8) - 1, and windows are processed in increasing order. Positions at
or beyond N in the last window take part in nothing.

The key of position p is the little-endian 32-bit word of its next four bytes,
K(p) = B[p] + 256 B[p+1] + 65536 B[p+2] + 16777216 B[p+3]. A position is hashable when p + 4 <= N.
The last three positions of a block are never hashable, so they never look up or insert.

Hash
~~~~

The 12-bit hash of a hashable position is an XOR mix of its key. With all values 32 bits wide and
``<<`` discarding bits above bit 31::

    X    = K ^ (K >> 13) ^ (K << 7)
    H    = (X ^ (X >> 12) ^ (X >> 24)) & 0xFFF
    bank = H[3:0]
    slot = H[11:4]

Every bit of H is the XOR of at most nine key bits, which fits one pipeline stage.

Position table
~~~~~~~~~~~~~~

The table has 4,096 entries in 16 banks of 256. An entry holds a valid bit, a position pos[15:0]
and the four bytes found there as key[31:0]. Every valid bit is cleared when a block starts, so no
entry written by an earlier block is ever a candidate.

Each bank serves one lookup and one insert per window. Of the hashable positions of window w whose
hash selects the same bank, the lowest position is the bank's winner. The other positions lose and
neither look up nor insert. Each winner p reads entry H(p) as it stands after every insert of
windows 0 to w - 1 and before any insert of window w. Then every winner writes
{valid = 1, pos = p, key = K(p)} into entry H(p). Two winners never share an entry, because their
banks differ.

A winner p has an accepted candidate when the entry it read is valid, the entry's key equals K(p),
and p < N - 12. The candidate's offset is O(p) = p - pos, which lies in 1 to 65535.

Chain offset
~~~~~~~~~~~~

Every window carries one chain offset C(w), decided from table results alone. C(-1) = 0, and 0
means "no offset". For window w:

1. If window w has no accepted candidate, C(w) = C(w - 1).
2. Otherwise, if the offset of any accepted candidate of window w equals C(w - 1),
   C(w) = C(w - 1).
3. Otherwise C(w) is the offset of the accepted candidate at the lowest position of window w.

A chain offset therefore survives as long as the table keeps confirming it, and a running match at
that offset continues into the next window without waiting for its compare result.

Compare set
~~~~~~~~~~~

Window w compares the 24 positions x = 8w - 8 to 8w + 15 against the bytes C(w) earlier. Its
compare bit E(w, x) is true exactly when C(w) != 0, 0 <= x - C(w), x < N and
B[x] = B[x - C(w)]. For any other x, E(w, x) is false. The hardware gets these bytes with one
history read of the 24 contiguous bytes at positions 8w - 8 - C(w) to 8w + 15 - C(w). Bytes of
that range at positions 8w - 8 or later are taken from the window pipeline instead of the history,
which makes offsets below 24, offset 1 included, behave like any other.

Parse
~~~~~

The parse walks the positions x = 0 to N - 1 in order. Its state is whether it is in a match, the
match start S, the match offset D and the literal start L, which is 0 at the start of the block. At
each position x of window w:

1. In a match, the match continues at x when x < N - 5 and either C(w) = D and E(w, x), or
   w >= 1, C(w - 1) = D and E(w - 1, x). Otherwise the match ends at x. The sequence with
   literals L to S - 1, offset D and match length x - S is emitted, and L becomes x.
2. Not in a match, including right after a match ended at x, a match starts at x when x < N - 12
   and E(w, x), E(w, x + 1), E(w, x + 2) and E(w, x + 3) are all true. Its offset D is C(w). Its
   start S is then extended backwards: S is the lowest s with s >= L and s >= 8w - 8 such that
   E(w, t) holds for every t from s to x - 1.

After the last position, the final sequence holds the literals L to N - 1 and no match. A match
always ends by x = N - 5, so the last five bytes are literals and no match starts within the last
12 bytes. Every match is at least 4 bytes long. A block shorter than 13 bytes is all literals.

Sequence encoding
~~~~~~~~~~~~~~~~~

Each sequence is written in the LZ4 block format. With LL the literal count and ML the match
length, it consists of

1. a token whose high nibble is min(LL, 15) and whose low nibble is min(ML - 4, 15),
2. when LL >= 15, the value LL - 15 as bytes of 255 followed by one byte below 255,
3. the LL literal bytes,
4. the offset as two bytes, low byte first,
5. when ML >= 19, the value ML - 19 as bytes of 255 followed by one byte below 255.

The final sequence has a low nibble of 0 and ends after its literals.

Raw blocks and CRC
~~~~~~~~~~~~~~~~~~

When the LZ4 block is N bytes long or longer, the block is stored raw, with the block itself as
payload and slen = N. Otherwise the payload is the LZ4 block and slen is its length. Note that every
block shorter than 15 bytes is raw. The CRC32C of the block (polynomial 0x1EDC6F41 reflected,
initial value and final XOR 0xFFFFFFFF) is reported with every block, raw or not.

Compression ratio
~~~~~~~~~~~~~~~~~

``make ratio`` compresses every 64 KiB block of the corpus of the test data specification with
this algorithm and with the lz4 library's default block compression, and reports the ratio of the
sums. The figure is in the README. JSON records and columnar integers lose most against the lz4
library, because a window compares at one offset only.

Interfaces
----------

The streams are those of the architecture document. blk, binfo and bdat are valid/ready streams.
src is a pulse stream with a credit return.

=============== ===== ===== ======================================================================
Port            Dir   Width Description
=============== ===== ===== ======================================================================
clk             in    1     clock
rst_n           in    1     asynchronous reset, active low
blk_valid       in    1     a block is dispatched to this engine
blk_ready       out   1     the engine takes a block
blk_job         in    4     job
blk_tag         in    3     tag
blk_len         in    17    block length N, 1 to 65536
src_valid       in    1     source beat (pulse)
src_data        in    512   beat data, byte 0 in bits 7:0
src_bytes       in    7     valid bytes in the beat, 1 to 64
src_eop         in    1     last beat of the block
src_err         in    1     the beat holds no source data and is compressed like any other
src_credit      out   1     one beat freed from the input FIFO (pulse, a cycle after the beat left)
binfo_valid     out   1     a finished block
binfo_ready     in    1
binfo_job       out   4     job of the block
binfo_tag       out   3     tag of the block
binfo_slen      out   17    payload length
binfo_raw       out   1     the payload is the block itself
binfo_crc       out   32    CRC32C of the block
bdat_valid      out   1     payload word
bdat_ready      in    1
bdat_data       out   256   payload bytes, low bytes first
bdat_last       out   1     last word of the payload
=============== ===== ===== ======================================================================

============ ======= =============================================================================
Parameter    Default Meaning
============ ======= =============================================================================
IN_BEATS     32      depth of the input FIFO in 64-byte beats, which en_top also gives en_dma as
                     the source stream's initial credit
============ ======= =============================================================================

A block starts with a blk transfer. Its bytes then arrive on the source stream in beats of 64 bytes,
every beat full except the one with src_eop. The windows are cut from blk_len, and src_bytes and
src_eop are only checked against it. When the block is finished, binfo is offered. After binfo is
taken, the payload follows on bdat as ceil(slen / 32) words with bdat_last on the final one, and the
unused high bytes of the final word are zero. The next binfo is offered only after the previous
payload's last word has been taken.

Design
------

The engine is a window pipeline (feed and stages s1 to s9), a sequence FIFO, a sequence encoder and
an output stage. The window pipeline takes one window per cycle. All of its stages advance together
and stop together when the pipeline stalls, so a stall delays windows without reordering anything.

Window pipeline
~~~~~~~~~~~~~~~

================ =========================================================================
Stage            Work
================ =========================================================================
feed             Holds the current beat and takes the next one from the input FIFO. Emits
                 window w with its 24 target bytes (windows w - 1, w and w + 1), which for
                 lane 7 needs the next beat at the FIFO head, writes window w into the
                 history write buffer and updates the CRC.
s1               Computes the 8 keys and hashes, which positions are hashable and may be
                 accepted, and the bank winners.
s2               Issues the 16 table reads, and reads and sets the valid bit of every
                 bank's winner.
s3               Writes the winners into the table, takes the table data, compares the keys
                 and computes the offsets.
s4               Decides C(w) and the history read address 8w - 8 - C(w).
s5               Issues the history read of the two rows that hold the 24 source bytes and
                 captures the write buffer rows among them. A complete row that the last
                 read also fetched is taken from that read's copy in s6 instead.
s6               Takes the two rows from the macros or the buffer copy and selects the 24
                 source bytes.
s7               Takes source bytes at or after position 8w - 8 from the target bytes and
                 forms the 24 compare bits E(w, x).
s8               Parses the window with the state of the previous one and finds up to two
                 finished sequences. It also reports the literal run it is in, as its start
                 L and the end up to which its literals are final.
s9               Computes their literal counts and match lengths and pushes them, together
                 with the final literal count on the last window and the inline literals,
                 into the sequence FIFO.
s10 to s12       Add up the LZ4 size of the entries pushed so far and tell the encoder once
                 it reaches N.
================ =========================================================================

The table banks are register files of two fakeregfile_128x64 macros each, behind en_ram_1r1w. The
platform's library does not define what a read returns while the same word is written, so a bank
never reads and writes one entry in the same cycle. A window's inserts are written in s3, one cycle
after its lookups. The next window's lookups are issued in that same cycle, and a lookup of the
entry that the previous window is writing is not sent to the macro but takes the written entry from
a forward register. A write is visible to every later read, so a lookup sees every insert of earlier
windows and none of its own window. The valid vector is 4,096 flops, cleared in one cycle when a
block starts, while the table data is left in place.

A window ends at most two sequences. When it ends two, the second starts its literals where the
first match ended in the same window, so it has at most 3 literals and a match of at most 7 bytes,
all within the window. s8 also keeps the literal run of a match when it is at most 8 bytes long and
lies in the window where the match starts and the one before it. The entry then carries those
literal bytes (up to 8 for the first sequence and 3 for the second), and the encoder needs no
history read for them.

The pipeline stalls in two cases: no write buffer row is free, or the sequence FIFO (16 entries) has
fewer than two free entries. When a stalled window has its history data in the macro outputs, a copy
is kept in s6, so the encoder may use the macros during the stall.

Consecutive windows read overlapping bytes, because a window reads 8 bytes further on than the one
before at the same chain offset. s5 therefore takes a row that the last window read also fetched
from that read's copy in s6, and reads only the rows it has not got. During a match at one offset
every row is read from a macro once instead of up to four times, which leaves the macros to the
encoder's copy reads. The filling row of the write buffer is never taken from the copy, because
bytes written into it since may be needed.

The literal run that s8 reports is final up to the start S of the running match, or, outside a match,
up to position 8w after window w, because a match that starts in a later window starts at or after
8w. The report is taken from the parse state registers and reaches the encoder two cycles later.

History and write buffer
~~~~~~~~~~~~~~~~~~~~~~~~

The history holds the current block in 8 single-port macros of 256 x 256 bits. Row r (bytes 32r to
32r + 31) is placed in macro r mod 8 at address r / 8, so the two rows of one read are in different
macros. A read touches its second row only when its bytes cross the end of the first. Window bytes
reach the macros through a write buffer of three 32-byte rows, one filling and up to two pending.
Every macro serves one access per cycle, in this order of priority:

1. the window read of s5,
2. the pending rows, each written when its macro is free,
3. the copy read of the encoder,
4. the raw copy read of the output stage, one row, while a raw block is sent.

The encoder and the raw copy are both served in a cycle when they need different macros. While no
buffer row is free, the raw copy goes ahead of the encoder, because a row held back for a raw block
is written only after the raw copy has read past it.

A pending row leaves the buffer only in the cycle its macro writes it. Both pending rows can belong
to the same macro, for example when window reads keep one row blocked while the other slot passes
through the next seven rows. The macro then takes the row of slot 0 first, and the row of slot 1
stays pending and is written in a later cycle.

Reads of a row that is filling or pending are served from the buffer and take no macro. A copy or
raw copy read of a row that the window read fetches in the same cycle shares that access. When the filling row is
full and both pending rows are still blocked, no row is free. The window pipeline then stalls for a
cycle and no window read is issued, so every pending row is written, except that of two rows of one
macro only the row of slot 0 is written. Such stalls occur when the history reads hit the macros of
both pending rows for several windows in a row, for example when every window reads from a
different record of a key table. The last window of a block completes its row, even a partial one,
so the block's last rows reach the macros soon after its last window, and a block starts only when
the buffer is empty.

Apart from rows held back for a raw block (see below), a stall cycle writes every pending row, and a
row completes every fourth window, so there is at most one stall cycle per 32 input bytes. The
window pipeline therefore never runs below 6.4 input bytes per cycle. The key-list block of the unit
test stalls for 2 cycles.

Sequence encoder
~~~~~~~~~~~~~~~~

The encoder takes the entries of the sequence FIFO through a register slice that keeps the FIFO
read multiplexer out of the encoder cycle. It cuts each sequence into pieces of up to 10 bytes of
token and literal length, up to 32 literal bytes, and up to 11 bytes of offset and match length.
A sequence of up to 32 literals
without length bytes takes one piece. The encoder produces one piece per cycle. When an entry holds
two sequences, the whole second sequence (at most 6 bytes) is appended to the last piece of the
first, so both leave in one cycle and a piece is at most 59 bytes long. The window pipeline produces
at most one entry per cycle, so the encoder keeps up with it unless a sequence needs several pieces.

Inline literals come with the entry. Other literals are read from the history as two adjacent rows,
so any 32 contiguous bytes take one read. The read of a piece is queued when the piece is built, and
the piece waits in a piece FIFO (8 entries) until its rows arrive in a literal FIFO. A register
slice behind the piece FIFO keeps its read multiplexer away from the byte shifters that join a
piece. Up to four reads
are outstanding from their request until their piece takes the rows, and both FIFOs are sized for
that. A read that waits for a free macro therefore holds up only the pieces behind it that need
the rows, while pieces in between keep the packer busy. A packer joins the pieces into 32-byte
words, which are written to the output buffer in the order the pieces were made. A sequence with
more than 32 literals that were not streamed takes further cycles when it ends. Length bytes leave
at up to eight bytes of 255 per piece, and at 40 while at least 40 bytes of 255 remain, with 32 of
them in the literal field.

The token in front of a literal run holds the match length, which is known only when the match ends.
A long run near the end of a block would then be copied after its last window. The encoder therefore
streams the literals of the run that the parse is in while it waits for the run's sequence. It
streams only when the sequence FIFO is empty, the run starts where the encoder's next sequence
starts (the run start L equals the encoder's position) and literal pieces have room. A run starts
streaming once it holds at least 256 final literals and U + 4,096 >= 2R, where U is the count of
its final literals and R = N minus the end of them, so that copying it after its match would reach
past the block's last window. A streamed run goes on streaming up to its final end. Stream pieces
hold only literals, 32 per piece, read from the history like other literals.

Streamed literals therefore stand in the output buffer before the token and length bytes of their
sequence. When the sequence arrives, the encoder writes its token and length bytes, then the literals
that were not streamed, the offset and the match length bytes, and sends a swap record
{b, c, d} to the output stage, all positions in bytes from the start of the block's payload as
written:

=========== =================================================================================
Position    Meaning
=========== =================================================================================
b           first streamed literal
c           token of the sequence, which follows the last streamed literal
d           first byte after the literal length bytes
=========== =================================================================================

The output stage reads [c, d) before [b, c), which restores the LZ4 order. Up to 16 records are
held, for the block being compressed and the blocks waiting in the output buffer. A run starts
streaming only while fewer than 14 records are held, so the record of a stream in flight always
finds room. A block with more streamed runs than that copies the further runs after their sequence,
which is slower and gives the same bytes.

The encoder counts the bytes of the pieces it has produced, streamed literals included. Once that
count reaches N the block is known to be raw, and the rest of its sequences are dropped without
reading literals. The count is compared a cycle late, so at most one piece more is made. s10 to s12
compute the size from the lengths alone and tell the encoder as soon as it reaches N, which ends
the copying of literals that a raw block never sends. Both rules decide raw exactly when the LZ4
block is N bytes or longer. The packer writes no word that starts at or beyond byte N, and no
streamed run starts once the block is known to be raw.

Output buffer and raw blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output buffer is 64 KiB in 8 single-port macros of 256 x 256, used as a ring of 2,048 rows.
Every block starts on a new row. A read for bdat takes priority over a packer write to the same
macro. The bytes of a block are read in payload order: up to b of the next swap record, then
[c, d), then [b, c), and on from d. Each read takes the bytes of one row up to the end of its
range, and a packer joins them into 32-byte bdat words, so a range that starts inside a row costs
one more cycle. A row goes back to the ring once every byte of it has been read. A raw block takes
the same path with whole rows from the history.

The next block may be compressed while en_merge still reads an earlier compressed block, and
the packer waits while the ring has no free row. A raw block gives its rows back to the ring at once
and is sent from the history, one row per bdat word in increasing order.

The next block may start as soon as en_merge has taken the binfo of a raw block, while its payload
is still being sent. Its history rows go to the same macro addresses as the raw block's rows, so a
pending row of the new block is held back in the write buffer until the raw copy has read past that
row. The engine does not take a block earlier, because en_split gives a block to the lowest-numbered
ready engine, and a block given to an engine whose raw block en_merge has not reached yet would wait
while another engine could have taken it. Held rows fill the buffer and stall the window
pipeline while the raw copy is slower than the new block. The raw copy of an earlier block reads the
macros only, never the buffer, which holds rows of the new block by then. The raw copy has its own
read of one row per cycle and does not take the encoder's copy read (see History and write buffer).

At most two raw blocks are held: the one being sent and the next block when it also went raw before
the first one was sent. The engine takes no new block while it holds a raw block that is not being
sent, while it holds two raw blocks, while the write buffer still holds a row, or while the FIFO of
finished blocks (4 entries) is full.

Throughput
~~~~~~~~~~

With a ready output, a block of N bytes takes at most ceil(N / 8) + 64 cycles from its blk transfer
to its binfo, plus its write buffer stall cycles. The 64 cycles cover the pipeline and the pieces
that follow the last window, such as the length bytes of a match that runs to the end of the block.
The bound holds for every block of the corpus, the 8-letter block, the key-list block, the block of
records repeating every 288 bytes and the second block of ``lzc_dr10``, which has a sequence in
almost every window with literal runs of more than 8 bytes at far offsets.

The unit tests ``lzc_rate`` and ``lzc_tail`` measure every 64 KiB block of the corpus and the blocks
below with a ready output. The largest count of each kind is given. The bound is 8,256 cycles plus
the stall cycles.

=================================== ========== ===================================================
Block                               Cycles     Note
=================================== ========== ===================================================
logs, JSON, sorted column           8,217
random column                       8,217      raw
random bytes                        8,219      raw, no sequence, streamed until it is known raw
2:1 generator                       8,217
zeros                               8,225      257 match length bytes after the last window
8 letters, uniformly random         8,216      about one sequence per window
key list                            8,218      2 write buffer stall cycles
records repeating every 288 bytes   8,232      288 literals and 256 length bytes at the end
``lzc_dr10`` second block           8,216      follows a raw block that is sent meanwhile
60,000 random bytes, then zeros     8,228      60,000 literals streamed
65,000 random bytes, then zeros     8,225      65,000 literals streamed
=================================== ========== ===================================================

Requirements
------------

- REQ-LZC-001: the payload of every non-raw block equals, byte for byte, the LZ4 block defined in
  the Algorithm section, and decodes with the LZ4 block format to the input block.
- REQ-LZC-002: a block whose LZ4 block is not shorter than the block is sent raw, with binfo_raw set
  and slen = N, and its payload is the block.
- REQ-LZC-003: binfo_crc is the CRC32C of the block.
- REQ-LZC-004: binfo_job and binfo_tag are those of the block's blk transfer, and blocks leave in
  the order they were dispatched.
- REQ-LZC-005: bdat carries exactly ceil(slen / 32) words after each binfo, with bdat_last on the
  final one only, and the bytes past slen in the final word are zero.
- REQ-LZC-006: input bubbles, beats flagged with src_err, and bdat or binfo backpressure never
  change the output.
- REQ-LZC-007: src_credit pulses once for every beat taken from the input FIFO, and no beat arrives
  at a full FIFO when en_dma sends no more beats than its credit allows.
- REQ-LZC-008: blocks of 1 to 13 bytes are sent raw.
- REQ-LZC-009: no entry written by an earlier block is a candidate in a later block.
- REQ-LZC-010: the write buffer never drops or overwrites a row, and every history read returns the
  bytes of the block already written at the rows it reads. A macro takes at most one pending row per
  cycle, and a pending row leaves the buffer only in a cycle in which its macro writes that row.
  When no buffer row is free, the window pipeline takes no window in that cycle, and every pending
  row that is not held back for a raw block is written, except that of two such rows on one macro
  one is written.
- REQ-LZC-011: a 64 KiB block of records repeating every 288 bytes is compressed without write
  buffer stalls, at no less than 7.9 input bytes per cycle from the blk transfer to binfo.
- REQ-LZC-012: valid is held until ready, and the payload of binfo and bdat is stable while valid is
  high and ready low.
- REQ-LZC-013: binfo of a block is offered only after the last bdat word of the previous block has
  been taken.
- REQ-LZC-014: with a ready output, every 64 KiB block of the corpus, a block of uniformly random
  bytes over 8 letters, a key-list block, a block of records repeating every 288 bytes and the two
  blocks of ``lzc_dr10`` take at most ceil(N / 8) + 64 cycles from the blk transfer to binfo, plus
  their write buffer stall cycles, of which there is at most one per 32 bytes.
- REQ-LZC-015: the next block can start while a raw block is still being sent, and a raw block's
  payload is the block even when later blocks are compressed meanwhile. Four engines on random data
  reach at least 26.04 input bytes per cycle in the PUT throughput run of 16 x 1 MiB objects at
  RS(12,4), 16 KiB unit and 10% ready deassertion.
- REQ-LZC-016: no table bank reads and writes the same entry in one cycle.
- REQ-LZC-017: the bound of REQ-LZC-014 also holds for a 64 KiB block that ends in a literal run of
  60,000 bytes or more followed by a match.
