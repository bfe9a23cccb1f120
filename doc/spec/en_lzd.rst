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

``lblk_ready`` is high only while the engine is idle. The engine becomes idle when the last ldout
word of the previous block has been taken, so an engine starts a block only after its previous block
has fully drained. ``lblk_ready`` is low while ``rst_n`` is asserted and may be high in the first
cycle after reset. A reset in the middle of a block abandons it.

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
