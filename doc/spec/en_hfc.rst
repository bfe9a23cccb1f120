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


Fill side (en_hfc_code)
-----------------------

en_hfc_code takes the source form of each coded block, classifies its bytes, counts them in the 12
stream histograms and builds the canonical codes of both classes. The payload arrives on ``fill``
as 32-byte words, which are split into two 16-byte steps for en_hfc_class, so a word is taken at
most every second cycle. The classified bytes go straight into en_hfc_hist, which never stalls.
When the histograms hold the whole block, en_hfc_build reads them, writes the code tables when the
block is kept and returns ``res``. The histograms are cleared from a register one cycle after the
``blk`` transfer, ahead of the block's first classified step.

One block is filled at a time. ``blk_ready`` is low from a block's ``blk`` transfer until the build
of that block has read the histograms for the last time, which happens before its table writes. The
next block's fill can therefore run while the previous block writes its tables and waits on
``res_ready``, and its build starts once that ``res`` is taken.

en_hfc_code meets the 2.083 ns clock in synthesis at the slow corner by the estimate of the layout,
with 76 ps to spare, in about 422,000 cells of which 80,000 are registers. The 12 histograms take
44,000 of the registers. The latest path is the classifier's hop chain.

Decisions where the archive format leaves the interface open:

- ``tab_code`` holds the codeword right-aligned, in bits ``len``-1 to 0, with bit ``len``-1 sent
  first. Bits above the length are zero, and a symbol of length 0 has code 0.
- A table write is issued in the cycle after ``tab_free`` is seen high. ``tab_free`` must stay high
  until the block's 512th write.
- A block that does not parse gets ``res`` with ``parse`` and ``keep`` clear and ``plen`` and
  ``slen`` zero, without a build. Its ``lit`` and ``seq`` count the bytes classified before the parse
  failed and have no further meaning.
- ``res`` of a parsing block carries ``plen`` and ``slen`` also when ``keep`` is clear.

Cycle counts
~~~~~~~~~~~~

Fill time is counted from the ``blk`` transfer to the last histogram update, with ``fill`` always
valid. Build time is counted from the start of the build to the release of the histograms. The
table writes and ``res`` follow, taking 514 cycles more when ``tab_free`` and ``res_ready`` are
high. Figures are from the unit testbench.

================================== ======== ============= =========================================
Block                              Bytes    Fill cycles   Build cycles
================================== ======== ============= =========================================
2:1 generator, compressed          32,936   2,088         1,052
2:1 generator, compressed          33,392   2,107         1,052
LZ4 text                           50,877   3,388         1,052
one 65,000-byte literal run        65,256   4,089         1,052
sequences of 3 or 4 bytes          20,985   2,251         1,052
runs of 255 in both lengths        39,940   2,632         1,052
raw text                           19,999   1,258         580
raw, 256 symbols, 11-bit limit     53,564   3,356         1,243
raw zeros                          10,000   633           527 (one symbol and an empty class)
1-byte block                       1        9             527
block that does not parse          4,219    272           1
================================== ======== ============= =========================================

The build of two classes of 256 symbols each takes 1,052 cycles when no length exceeds 11, and the
passes of the length limit add to that. The longest build seen in the unit cases is 1,272 cycles. The load, the merge, the depth pass and the walk take about 256 cycles each. A class of
fewer symbols merges and assigns depths in fewer cycles, but the build waits for the slower class.

Requirements
~~~~~~~~~~~~

- REQ-HFC-101: every block taken on ``blk`` gets exactly one ``res``, in order. ``parse`` is set
  exactly when the block is raw or its payload parses as LZ4.
- REQ-HFC-102: for a parsing block, ``lit`` and ``seq`` are L_total and S_total, and ``slen`` and
  ``plen`` are the stream lengths and archive payload length that the codes of the archive format
  give.
- REQ-HFC-103: ``keep`` is set exactly when the block parses and ``plen`` + 512 is at most the
  block length. A kept block gets 512 table writes, class 0 symbols 0 to 255 then class 1, each in
  a cycle after ``tab_free`` was high, all before its ``res``. Any other block gets none.
- REQ-HFC-104: the fill of 2:1 blocks runs at 15.75 bytes per cycle or more, and the build of any
  block releases the histograms within 1,500 cycles of its start.

en_hfc_class
------------

en_hfc_class classifies a source form of LANES bytes per step (16 in en_hfc_code, 8 in the
encoder) by the parse of the archive format. LANES must be a multiple of 4.

============ ===== ============================================================================
Port         Dir   Fields
============ ===== ============================================================================
st           in    valid/ready, raw, len[16:0]: a block starts
in           in    valid/ready, data[LANES*8-1:0], bytes[CNT_W-1:0]; LANES bytes except on the
                   block's last step
out          out   valid/ready, data, bytes, seq[LANES-1:0] (1 for a sequence byte), last,
                   parse (with last: the payload parses, always 1 for raw)
============ ===== ============================================================================

CNT_W is $clog2(LANES + 1). ``st`` is taken when the previous block's last step has left the
input stages, and the output of that step may still wait on ``out_ready``.

The input passes through a skid register (en_pipe), so ``in_ready`` is a register output. A step
is then loaded into one of two slots, while the parse works on the other. On loading, every lane
gets two decode entries, each giving the cursor after an element that starts at the lane. The
first is for a token at the lane, decoded with its literal length byte when that byte is in the
step and is not 255. The second is for a run of match length bytes from the lane, up to and
including the token after it. A lane also keeps the first lane at or after it that is not 255 and
the cursor after a single literal length byte at the lane.

The parse cursor holds the position of the next token relative to the step, the number of offset
bytes in front of it, whether match length bytes come first, and the literal length so far. In one
cycle the cursor makes up to four hops, each a lookup of one decode entry at the cursor, so one
sequence takes one hop. A literal length byte that opens a step is taken at the start of the
chain. A run of literal length bytes that holds a 255 takes a cycle of its own, and its literals
one more. Positions inside the hop chain are kept to LANE_W + 2 bits and saturate. A step leaves
when the cursor has passed its last byte, so a step with more than four sequences takes a second
cycle. The output fields load whenever the output register is free, and only ``out_valid`` waits
on the parse.

The parse succeeds when the block's last step leaves with its literal run ending exactly at the
step's end, that is with the cursor two offset bytes past it.

- REQ-HFC-110: ``out_seq`` marks exactly the sequence bytes of the parse in the archive format,
  for LANES = 8 and 16, a raw block has no sequence byte, and ``out_parse`` is valid with
  ``out_last``.

en_hfc_hist
-----------

en_hfc_hist counts the 16-lane output of en_hfc_class in 8 literal histograms of 14-bit counters
and 4 sequence histograms of 15-bit counters, all in flops. It has no ready, and ``clear`` resets
every counter in one cycle at the start of a block.

============ ===== ============================================================================
Port         Dir   Fields
============ ===== ============================================================================
clear        in    zero every counter and total
in           in    valid, data[127:0], bytes[4:0], seq[15:0], last, from en_hfc_class
done         out   pulse after the block's last step is counted
lit_total    out   [16:0] literals of the block
seq_total    out   [16:0] sequence bytes of the block
rot          in    rotate every histogram by one symbol
head         out   [179:0] count of the head symbol of stream i in bits 15i+14:15i
============ ===== ============================================================================

The update takes three stages. The first compacts the literals and the sequence bytes of a step
in source order. The second assigns them to stream slots with the running totals, so literal
rank r of the step goes to stream (L + r) mod 8 in slot r / 8, and sequence rank r to stream
8 + (S + r) mod 4 in slot r / 4. The third adds each slot's symbol into its stream's counters,
so a literal counter takes up to 2 and a sequence counter up to 4 per cycle. ``done`` follows the
last step by four cycles.

The histograms are read by rotation. After x rotations ``head`` holds the counts of symbol x, and
256 rotations bring every counter back to its place.

- REQ-HFC-120: literal i of a block is counted in stream i mod 8 and sequence byte j in stream
  8 + j mod 4, and no count of an earlier block remains.

en_hfc_build
------------

en_hfc_build runs the code construction of the archive format for both classes side by side, one
en_hfc_build_code per class, then sums the stream lengths and decides the form.

============ ===== ============================================================================
Port         Dir   Fields
============ ===== ============================================================================
start        in    valid/ready, parse, len[16:0], lit[16:0], seq[16:0]
hist         out   rot, done (the histograms are released), and head[179:0] in
tab          out   as ``tab`` of en_hfc_code, with tab_free in
res          out   as ``res`` of en_hfc_code
============ ===== ============================================================================

The build goes through these phases:

1. Load. The histograms rotate 256 times and the class count of each symbol, the sum over the
   class's streams, is shifted into a flop array. The rank of each symbol in the order of step 2
   is found by broadcast. The new symbol is compared with every loaded one, each loaded symbol of
   a count at least as high moves one place up, and the new symbol's rank is the number of loaded
   symbols of a lower count. Symbols of count 0 get no rank.
2. Merge. One join per cycle takes the two lightest heads of the leaf queue and the node queue.
   The leaf weights two and three places ahead are looked up by rank, and the node weights come
   from a flop array with the node of the current join bypassed. Each node keeps its parent and
   its number of leaf children.
3. Depths. A backward pass from the root gives each node its depth, and bits[d] gathers the leaf
   children of the nodes at depth d - 1.
4. Limit. The loop of step 4 runs on bits[]. Several of its passes are taken in one cycle, either
   all passes whose donor lies two levels below the level, or the climb of the donor up to there,
   one level per pass, with the up to two passes that follow the climb. The result is that of the
   passes one at a time. The longest limit seen in a search over deep histograms takes about 230
   cycles.
5. Codes. The count of lengths up to each length and the first codeword of each length are built
   in 11 cycles.
6. Walk. The symbol arrays and the histograms rotate once more. The length of each symbol follows
   from its rank and the counts of step 5, and each stream adds count times length. The stream
   lengths and ``plen`` follow in 13 cycles, and ``done`` releases the histograms.
7. Tables. When the block is kept, the arrays rotate once per write, class 0 and then class 1,
   and each length's codeword counter gives the code and counts up.

A class of no symbol gets lengths 0, and a class of one symbol gets length 1 and code 0, without
steps 2 to 4.

- REQ-HFC-130: the code lengths of each class are those of steps 1 to 5 of the archive format,
  ties included, and no length exceeds 11.
- REQ-HFC-131: the codewords are those of step 6, and the lengths of a class of two or more
  symbols sum to 2048 in units of 2^(11 - length).
