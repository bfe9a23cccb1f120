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
                 buffers, drain, clen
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

