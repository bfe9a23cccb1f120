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

Interface of en_hfd_table and en_hfd_sym
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

en_hfd_table takes the code lengths of one block as 8 words of 256 bits (words 0 to 3 the literal
code, 4 to 7 the sequence code, 64 lengths per word with symbol 64w + i in bits 4i+3:4i of word w)
into its idle bank, with the totals of both classes, and answers with ``ok`` or the lowest of
kinds 3, 4 and 5 that holds. A bank is selected for decoding by a bank bit that the decoders carry.

en_hfd_sym takes its stream's bytes as words of 32 bits (most significant byte first in the stream
order), the symbol count of its stream and its class's table, and emits one symbol per cycle while
its output is ready. It reports the end of its stream, kind 7 when the stream runs short or holds a
pattern that is no codeword, and kind 8 when bits are left over or padding is not zero.
