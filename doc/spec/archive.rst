Archive format
==============

Objects written for a tier entry whose format bit is set are stored in the archive format. Each
block of such an object is entropy coded by en_hfc on the way to en_stripe and decoded by en_hfd on
the way out of en_get. The archive block is a lossless recoding of the block's stored form, which is
the LZ4 block or the raw block that en_merge wrote, so the decoder gives that form back byte for byte
and the rest of the read path stays as it is. Requirements are numbered ``REQ-ARC-nnn``.

Block header
------------

The block header of the interface document gains the archive bit.

====== ========================================================================
Bits   Field
====== ========================================================================
16:0   stored length: payload bytes after the header
29:17  zero
30     archive: the payload is an archive block
31     raw: the payload is the block itself
63:32  CRC32C of the uncompressed block
====== ========================================================================

An archive block keeps the CRC32C of the uncompressed block in its header. Its stored length is
the length of the archive payload. A header with both archive and raw set is malformed.

- REQ-ARC-001: a header with archive set has raw clear, a stored length of the archive payload and
  the CRC32C field of the block it recodes.
- REQ-ARC-002: a header with archive and raw both set is malformed and is never written.

Source form and byte classes
----------------------------

The source form is the payload of an LZ4 block (raw clear) or of a raw block (raw set), with n
bytes, 1 <= n <= 65536. Its bytes fall into two classes: literals, and sequence bytes (tokens,
length extension bytes and offsets). A raw source form is all literals.

An LZ4 payload is classified by a syntactic parse from position p = 0:

1. The byte at p is a token (sequence byte). p advances by one.
2. With L the high nibble of the token, when L = 15 the following bytes are literal length extension
   bytes (sequence bytes), each adding its value to L, up to and including the first byte that is
   not 255.
3. The next L bytes are literals.
4. When p now equals n, the parse ends and the payload parses. Otherwise two offset bytes follow
   (sequence bytes), and when the low nibble of the token is 15, match length extension bytes
   (sequence bytes) up to and including the first that is not 255. The parse then goes on at
   step 1.

A payload does not parse when any of these bytes would lie at or beyond position n, or when the
parse reaches position n anywhere but at the end of step 3. Offsets and match lengths are not
checked. Literal i, counted from 0 in source order, belongs to stream i mod 8, and sequence byte j
to stream 8 + (j mod 4). L_total and S_total are the counts of literals and sequence bytes, so
L_total + S_total = n.

- REQ-ARC-010: the classes and stream numbers of every byte of a source form are those of the parse
  above, and a raw source form is all literals.

Archive payload
---------------

The payload is a descriptor of 296 bytes followed by the 12 streams, stream 0 first, each directly
after the previous one. Fields of more than one byte are little-endian.

======= ======= =====================================================================
Offset  Bytes   Field
======= ======= =====================================================================
0       1       form: bit 0 set when the source form is raw; bits 7:1 zero
1       3       n, the length of the source form (1 to 65536)
4       4       CRC32C of the n bytes of the source form
8       3       L_total, literals
11      3       S_total, sequence bytes
14      2       zero
16      24      byte length of stream i at 16 + 2i, i = 0 to 11
40      128     literal code: the length of symbol 2i in bits 3:0 of byte 40 + i, of
                symbol 2i + 1 in bits 7:4
168     128     sequence code, laid out as the literal code
296             stream 0, then streams 1 to 11
======= ======= =====================================================================

A code length of 0 means that the symbol does not occur in the class. Every other length is 1
to 11. The stored length of an archive block is 296 plus the sum of the 12 stream lengths.

Streams
-------

Each stream holds the codewords of its symbols in source order. Codewords are written most
significant bit first, and bits fill each byte from bit 7 down to bit 0. The last byte of a stream
is completed with zero bits, so the stream length is the number of its code bits divided by 8 and
rounded up. A stream with no symbol has length 0. Literal stream s holds (L_total + 7 - s) / 8
symbols and sequence stream 8 + s holds (S_total + 3 - s) / 4, rounded down.

- REQ-ARC-020: an archive block holds the descriptor above and the 12 streams, each holding its
  symbols' codewords most significant bit first, zero-padded to a whole byte.

Code construction
-----------------

Each class gets its own canonical Huffman code, built from the byte histogram of that class in
the block. With c(x) the count of symbol x in the class and m the number of symbols whose count is
not zero:

1. m = 0: every length is 0. m = 1: the one symbol gets length 1, so its codeword is the single
   bit 0. Otherwise steps 2 to 6 apply.
2. Sort. The m symbols are ordered by count ascending, and symbols of equal count by symbol value
   descending. This gives the list q[0] to q[m-1].
3. Merge. Two queues are used: the leaves q[0] to q[m-1] in order, and the internal nodes in the
   order of their creation, which starts empty. m - 1 times, the two lightest heads are taken one
   after the other and joined into an internal node whose weight is the sum of theirs, appended to
   the internal queue. When the heads of the two queues weigh the same, the leaf is taken first.
   The last node is the root. The depth of a leaf is the number of joins on its path to the root,
   and bits[d] counts the leaves of depth d. Depths never exceed 24 for a block of 65536 bytes.
4. Limit. For d from 24 down to 12, while bits[d] > 0: let j be the largest index below d - 1
   with bits[j] > 0; then bits[d] -= 2, bits[d - 1] += 1, bits[j + 1] += 2 and bits[j] -= 1.
5. Assign. Taking the symbols in the order q[m-1], q[m-2] down to q[0], the first bits[1] get
   length 1, the next bits[2] length 2, and so on up to length 11.
6. Canonical codewords. Symbols are ordered by length ascending and, within one length, by symbol
   value ascending. The first gets the codeword of all zeros. Each following codeword is the
   previous one plus one, shifted left by the difference of the two lengths.

Step 4 keeps the sum of 2^(11 - length) over the symbols at 2048, so every code of two or more
symbols is complete. The code is a function of the histogram alone, which makes the archive block a
deterministic function of the source form.

- REQ-ARC-030: the code lengths of each class are those of steps 1 to 5, and the codewords those of
  step 6.
- REQ-ARC-031: no code length exceeds 11, and a class of two or more symbols has a complete code.

Choice of form
--------------

en_hfc codes a block only when all of these hold: the object's tier entry has the format bit set,
the block's header has archive and raw clear and parses as LZ4, or has raw set and archive clear,
and the archive payload is at least 512 bytes shorter than the source form. Any other block is
stored as it came, header and payload unchanged. The 512-byte margin keeps every kept archive
block inside one 64 KiB output buffer with its streams on 32-byte boundaries. Because a block is
stored in its source form unless the archive form is shorter, the admission bound W = len + 8 per
block holds for both formats.

- REQ-ARC-040: a block is replaced by its archive form exactly when the conditions above hold, and
  is otherwise passed with header and payload unchanged.
- REQ-ARC-041: an archive block is never longer than its source form less 512 bytes.

Decoding and rejection
----------------------

en_hfd decodes every block whose header has archive set and raw clear, in an object that it is told
to decode. It rejects the block when any of the following holds. The kind is reported with the
block, and the codes are in en_defs.vh (``EN_HFD_REJ_*``).

===== ============= ==============================================================================
Code  Kind          Condition
===== ============= ==============================================================================
1     RESERVED      form bits 7:1 or bytes 14 and 15 are not zero
2     SOURCE        n is 0 or over 65536, L_total + S_total is not n, or the form is raw and
                    S_total is not 0
3     LENGTHS       a code length over 11, a length in a class whose total is 0, or no length in a
                    class whose total is not 0
4     OVERSUB       a class's sum of 2^(11 - length) exceeds 2048
5     INCOMPLETE    a class's sum is below 2048 and the class has more than one symbol, or its one
                    symbol has a length other than 1
6     STORED        the stored length is below 296, is not 296 plus the stream lengths, or is more
                    than n - 512
7     SHORT         a stream ends before its last symbol, or holds a bit pattern that is no codeword
8     LEFTOVER      a stream holds 8 or more bits after its last symbol, or a padding bit is 1
9     PARSE         the rebuilt form does not parse as LZ4 (raw clear) with exactly L_total literals
10    CRC           the CRC32C of the rebuilt n bytes differs from the descriptor's
===== ============= ==============================================================================

Kinds 1 to 6 are found from the descriptor and the header before any byte of the block is
output, and the lowest code that holds is reported. Kinds 7 to 10 are found while the block is
rebuilt, and the one reported is one of those that hold.

- REQ-ARC-050: a decoded block comes out as a header with archive clear, raw equal to the form bit,
  stored length n and the same CRC32C field, followed by the n bytes of the source form.
- REQ-ARC-051: a block of kind 1 to 6 comes out unchanged, header and payload, and is marked bad.
- REQ-ARC-052: a block of kind 7 to 10 comes out as a header of REQ-ARC-050 followed by exactly n
  bytes, and is marked bad.
- REQ-ARC-053: every block is taken exactly to its stored length and leaves within the cycle bound
  of the en_hfd specification, whatever its payload.

Objects and aborts
------------------

Both coders work on objects: streams of 1 to 32 bytes per word, with ``last`` on an object's final
word. The header of the first block starts at the object's first byte, and each next header
follows the previous block's payload. A header whose stored length is 0 or over 65536, or whose
archive and raw bits are both set, is passed on with every byte after it in the object, unchanged
and uncoded. An object may end inside a block, as it does when an abort cuts it short. The bytes
of that partial block then pass unchanged, and the object's final word still carries ``last``.

Each coder serves one object at a time and keeps the blocks of an object in order, so a block that
passes waits for an older block that is being coded.

- REQ-ARC-060: every byte of an object leaves a coder once, in order, as a coded, decoded or
  unchanged block, and the object's last word carries ``last``.
- REQ-ARC-061: a header with a stored length of 0 or over 65536, or with both bits set, and every
  later byte of its object pass unchanged.
- REQ-ARC-062: an object that ends inside a block passes that block's bytes unchanged and ends with
  ``last``.

Registers and records
---------------------

Bit 12 (FORMAT) of each policy tier entry TIER0 to TIER3 selects the archive format for objects
written for that tier, and resets to 0 (LZ4). Byte 32 of the placement record holds the format of
the tier the record was written for (0 LZ4, 1 archive), and the CQ entry of a MIGRATE carries the
clen of the new placement.

================================= ============ =============== ===================
Call                              en_hfd       en_hfc          record byte 32
================================= ============ =============== ===================
PUT to an LZ4 tier                not used     passes          0
PUT to an archive tier            not used     codes           1
GET                               decodes      not used        read, not checked
MIGRATE to an LZ4 tier            decodes      passes          0
MIGRATE to an archive tier        passes       codes           1
SCRUB                             not used     not used        read, not checked
================================= ============ =============== ===================

A MIGRATE is admitted with its stored clen in place of the worst-case size W of a PUT. Decoding
can lengthen an object of the archive format up to W, so a MIGRATE whose record holds 1 in byte 32
is admitted with W = len + 8 per block instead, whatever its new tier.

- REQ-ARC-070: TIER0 to TIER3 bit 12 reads back as written and resets to 0, and an object's blocks
  are coded exactly when the tier entry chosen at its admission has the bit set.
- REQ-ARC-071: record byte 32 holds the format bit of the tier entry the record was written for.
- REQ-ARC-072: the CQ entry of a MIGRATE that completes OK carries the clen of the new placement.
- REQ-ARC-073: a MIGRATE whose record holds 1 in byte 32 is admitted with W = len + 8 per block in
  place of its stored clen.

Budget
------

``python3 dv/model/arc_budget.py`` works out the cycle budget of both coders from the model's own
blocks of a 1 MiB object of 2:1 data (16 blocks, about 33,500 bytes of source form each, 75 to 77%
literals). en_hfc fills at 16 bytes per cycle, encodes 8 source bytes per cycle and drains 32 bytes
per cycle, with two block buffers and two output buffers. Code construction of one class is taken
as 256 + 2(m - 1) + s + m cycles (insertion sort, merges, depth pass, the s single steps of the
limit including the search for j, assignment). Both classes are built in parallel, and the 512
table writes with their canonical codewords follow on the one table port, so a block of 256
symbols in each class needs 1,545 cycles and the steps of its limit. The histograms are taken to be busy until construction
ends. en_hfd fills its block buffer at 32 bytes per cycle, builds the tables in 8 cycles and runs
its 12 decoders at one symbol per cycle each. Its output feeds the two decompressors in turn, which
give 15 output bytes per cycle each.

=========================================== ========= ==========
Figure                                      Model     Target
=========================================== ========= ==========
en_hfc construction, cycles per block       1,546     1,500
en_hfc fill and construction, worst block   3,719     4,059
en_hfc steady state, source B/cycle         7.999     8
en_hfc PUT of 1 MiB, input B/cycle          14.6      14
en_hfd decode, source B/cycle               10.6      8
archive degraded GET, output B/cycle        15.6      12
=========================================== ========= ==========

Fill and construction must end before the previous block's encoding does, and the shortest
encoding is 4,059 cycles. Construction comes out 46 cycles over its target of about 1,500 cycles in
this estimate, and it is still hidden behind the encoding. The encoder sets the steady state of en_hfc, and it loses one cycle per block on the last, partial
group of 8 bytes. The PUT and GET figures expose the first block's fill and construction, and the
last block's decompression. The rebuild of erased shards is not included in the GET figure.
