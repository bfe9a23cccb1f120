Common library
==============

The common library in ``rtl/common`` holds the memories, FIFOs, CRC and Galois-field arithmetic,
arbiters, reset synchronizer and byte-stream modules that the units share. Every module is
Verilog-2005, runs on the single clock ``clk`` and, where it holds control state, resets through the
active-low asynchronous ``rst_n``. Datapath registers are not reset. ``rtl/common.f`` lists the files
in dependency order, and simulations of the memory wrappers also need ``dv/macros.f``, which holds
the behavioural models of the ASAP7 macros.

All streams use the valid/ready handshake of the architecture. A transfer happens in a cycle where
both are high, and a producer keeps valid and its payload stable until the transfer. Byte lanes are
little-endian: byte 0 of a word is bits 7:0.

========================== ===============================================================
Module                     Function
========================== ===============================================================
en_ram_sp                  single-port RAM, flops or fakeram7_256x256 macros
en_ram_1r1w                one read and one write port, flops or fakeregfile macros
en_fifo                    first-word-fall-through FIFO, flops or en_ram_1r1w
en_pipe                    register slice with registered outputs
en_rst_sync                two-flop reset synchronizer
en_crc32c_8                CRC32C update by 0 to 8 bytes, combinational
en_crc32c_32               CRC32C update by 0 to 32 bytes, combinational
en_crc32c_32p              CRC32C update by 0 to 32 bytes with the data stage registered
en_crc32c_fold             data term of a CRC32C update (used by the three above)
en_crc32c_adv              state term of a CRC32C update (used by the three above)
en_gf_mul                  GF(2^8) multiplier, polynomial 0x11D
en_arb_rr                  round-robin arbiter
en_arb_wrr                 weighted round-robin arbiter
en_onehot_mux              selects one of N words by a one-hot select
en_pack                    byte packer, variable-length input words to full output words
en_realign                 moves a payload that starts at any lane of a beat to lane 0
========================== ===============================================================

Memories
--------

en_ram_sp and en_ram_1r1w choose their implementation from the array size. An array of WIDTH x
DEPTH bits up to 4,096 bits is a flop array. A larger array is a grid of ASAP7 macros. The grid has
one column per started macro width and one row per started macro depth. The address splits into
the macro address (low bits) and the row number (high bits). Width padding is written as zero and
never read back, and the words of the last row above DEPTH are never addressed.

============ ================== ============ ============ ==================================
Wrapper      Macro              Macro words  Macro bits   Grid
============ ================== ============ ============ ==================================
en_ram_sp    fakeram7_256x256   256          256          ceil(WIDTH/256) x ceil(DEPTH/256)
en_ram_1r1w  fakeregfile_64x64  64           64           ceil(WIDTH/64) x 1, DEPTH <= 64
en_ram_1r1w  fakeregfile_128x64 128          64           ceil(WIDTH/64) x ceil(DEPTH/128)
============ ================== ============ ============ ==================================

For example, the 64 KiB history of en_lzc (256 x 2048) is 1 x 8 fakeram7_256x256, and a 256 x 48
position table is 1 x 2 fakeregfile_128x64 with 16 bits of padding per word. The regfile write mask
is tied high.

The macro output is only used in the cycle after a read. The wrapper registers that a read took
place and which row it addressed, selects the row in the next cycle, and keeps a copy of the result
that it replays until the next read. Both wrappers therefore hold their read data in the same way
whichever implementation is built. The read data is undefined until the first read.

The read flag, the row number and the copy have no reset, and the wrappers have no ``rst_n``. The
flag is loaded from the read enable on every clock, so it is defined from the first clock edge on,
and the copy is loaded only in the cycle after a read.

DEPTH must be at least 2. The address width is ``$clog2(DEPTH)``, and an address at or above DEPTH
is illegal (the bound checkers flag it).

en_ram_sp
~~~~~~~~~

======= ===== =================== =====================================================
Port    Dir   Width               Description
======= ===== =================== =====================================================
clk     in    1
en      in    1                   access in this cycle
we      in    1                   write when high, read when low
addr    in    $clog2(DEPTH)
wdata   in    WIDTH
rdata   out   WIDTH               word read by the last read
======= ===== =================== =====================================================

- REQ-COM-001: a read of en_ram_sp (en high, we low) presents on rdata, in the next cycle, the word
  last written to that address.
- REQ-COM-002: en_ram_sp rdata keeps the word of the last read through later write and idle cycles
  until the next read.
- REQ-COM-003: en_ram_sp is a flop array when WIDTH x DEPTH is at most 4,096 bits and a grid of
  ceil(WIDTH/256) x ceil(DEPTH/256) fakeram7_256x256 macros otherwise.
- REQ-COM-004: en_ram_sp behaves identically for shapes that fill the macros partly in width, in
  depth or in both.

en_ram_1r1w
~~~~~~~~~~~

======= ===== =================== =====================================================
Port    Dir   Width               Description
======= ===== =================== =====================================================
clk     in    1
rd_en   in    1                   read in this cycle
rd_addr in    $clog2(DEPTH)
rd_data out   WIDTH               word read by the last read
wr_en   in    1                   write in this cycle
wr_addr in    $clog2(DEPTH)
wr_data in    WIDTH
======= ===== =================== =====================================================

A read and a write of the same address in one cycle return an undefined word, because the
platform's register-file library does not state what such a read returns. The macro models return
unknown data for it, so a user that does it fails its tests. A user that needs the word being
written forwards it, and a read in a later cycle returns it.

- REQ-COM-005: a read of en_ram_1r1w presents on rd_data, in the next cycle, the word last written
  to that address before the read cycle, and rd_data keeps that word until the next read.
- REQ-COM-006: a read and a write of the same en_ram_1r1w address in one cycle leave the write
  intact, and a read in a later cycle returns the new word. The word read in that cycle is
  undefined.
- REQ-COM-007: en_ram_1r1w is a flop array when WIDTH x DEPTH is at most 4,096 bits, otherwise a grid
  of fakeregfile_64x64 macros when DEPTH is at most 64 and of fakeregfile_128x64 macros when DEPTH
  is larger, with ceil(WIDTH/64) columns.
- REQ-COM-008: en_ram_1r1w behaves identically for shapes that fill the macros partly in width, in
  depth or in both.

Macro models
~~~~~~~~~~~~

``dv/macros`` holds one simulation model per macro with the module name and pins of its LEF view.
A model stores writes at the clock edge and drives the read word in the cycle after a read. A
register-file model returns unknown data for a read of the word written in the same cycle. In every
other cycle its output is unknown, so a wrapper that relied on the macro output holding would fail
its tests. Memory contents start random. The models are for simulation only, and synthesis takes the
macros as black boxes.

FIFO
----

en_fifo is a synchronous first-word-fall-through FIFO: the oldest word is on out_data whenever
out_valid is high. A FIFO of up to 4,096 bits keeps its words in flops and reads them through a
multiplexer. A larger FIFO keeps them in an en_ram_1r1w and reads ahead into a three-word output
buffer. The buffer has room for every read in flight, so out_ready does not reach the RAM controls.

========= ===== =================== =====================================================
Port      Dir   Width               Description
========= ===== =================== =====================================================
clk       in    1
rst_n     in    1
in_valid  in    1
in_ready  out   1                   low exactly when count equals DEPTH
in_data   in    WIDTH
out_valid out   1
out_ready in    1
out_data  out   WIDTH               oldest word
count     out   $clog2(DEPTH+1)     words accepted and not yet delivered
========= ===== =================== =====================================================

in_ready depends only on registered state. A FIFO with DEPTH 1 therefore accepts a word only in
cycles where it is empty and moves one word every other cycle.

========================= ============================ ===========================
Storage                   Write to out_valid (empty)   Sustained rate
========================= ============================ ===========================
flops (<= 4,096 bits)     1 cycle                      1 word per cycle, DEPTH >= 2
en_ram_1r1w (> 4,096)     3 cycles                     1 word per cycle
========================= ============================ ===========================

- REQ-COM-010: en_fifo delivers every accepted word exactly once, in the order of acceptance.
- REQ-COM-011: en_fifo count equals the words accepted and not yet delivered, in_ready is low exactly
  when count equals DEPTH, and out_valid is low when count is zero.
- REQ-COM-012: a word written into an empty en_fifo is presented with out_valid one cycle later for
  flop storage and three cycles later for RAM storage.
- REQ-COM-013: with in_valid and out_ready held high, en_fifo with DEPTH of at least 2 transfers one
  word in and one word out every cycle, and with DEPTH 1 every other cycle.
- REQ-COM-014: while out_valid is high and out_ready low, en_fifo keeps out_valid high and out_data
  unchanged.

Register slice
--------------

en_pipe cuts a stream into two timing paths at full throughput. It holds an output register and a
skid register. A word is taken into the output register when that register is empty or being read,
and otherwise into the skid register, which refills the output register first. in_ready is low while
the skid register is full. in_ready, out_valid and out_data all come straight from flops, so neither
the payload nor out_ready crosses the slice within a cycle.

========= ===== ======= =====================================================
Port      Dir   Width   Description
========= ===== ======= =====================================================
clk       in    1
rst_n     in    1
in_valid  in    1
in_ready  out   1       low while two words are held
in_data   in    WIDTH
out_valid out   1
out_ready in    1
out_data  out   WIDTH   oldest word
========= ===== ======= =====================================================

- REQ-COM-015: en_pipe delivers every accepted word exactly once, in the order of acceptance.
- REQ-COM-016: a word accepted by an empty en_pipe is presented with out_valid in the next cycle.
- REQ-COM-017: with in_valid and out_ready held high, en_pipe transfers one word in and one word out
  every cycle.
- REQ-COM-018: while out_valid is high and out_ready low, en_pipe keeps out_valid high and out_data
  unchanged.
- REQ-COM-019: en_pipe holds at most two words and accepts two words while out_ready stays low.
  in_ready, out_valid and out_data do not change between clock edges when the inputs do.

Reset synchronizer
------------------

en_rst_sync asserts its output asynchronously and releases it through two flops clocked by clk.

========== ===== ===== ==============================================================
Port       Dir   Width Description
========== ===== ===== ==============================================================
clk        in    1
rst_n_in   in    1     asynchronous reset, active low
rst_n_out  out   1     reset for the clock domain, active low
========== ===== ===== ==============================================================

- REQ-COM-020: rst_n_out goes low as soon as rst_n_in goes low, without a clock edge, and stays low
  while rst_n_in is low.
- REQ-COM-021: after rst_n_in rises between two clock edges, rst_n_out rises at the second rising
  edge of clk.

CRC32C
------

The CRC modules compute the CRC32C next state (Castagnoli, polynomial 0x1EDC6F41 reflected, shift
constant 0x82F63B78) for a word of which the low ``bytes`` lanes are valid. Bytes are taken from lane
0 upwards and each byte from bit 0 upwards. The register is raw, so a user starts from 32'hFFFFFFFF,
updates it with every word of the message and inverts it at the end. Lanes at and above ``bytes``
are ignored, and a word with ``bytes`` zero leaves the state unchanged.

The update is built from two linear terms. Leading zero bytes do not change a CRC that starts from
zero, so en_crc32c_fold shifts the valid bytes to the top of the word and applies one fixed XOR
matrix to every length. en_crc32c_adv advances the state over ``bytes`` zero bytes by two short
matrix stages, one for bytes modulo 4 and one for the multiple of 4. The output is the XOR of the
two terms. The matrices are computed by constant functions at elaboration.

en_crc32c_8 and en_crc32c_32
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======== ===== ========================= ====================================================
Port     Dir   Width (8 / 32)            Description
======== ===== ========================= ====================================================
crc_in   in    32                        raw state before the word
data     in    64 / 256
bytes    in    4 / 6                     valid low bytes, 0 to 8 / 0 to 32
crc_out  out   32                        raw state after the word
======== ===== ========================= ====================================================

Both are combinational. en_crc32c_32 between registers, with its output fed back to crc_in,
closes 480 MHz at the slow corner in synthesis, so a 32-byte update fits in one cycle.

en_crc32c_32p
~~~~~~~~~~~~~

en_crc32c_32p registers the data term and the byte count, and applies the state term in the next
cycle. Only the state term lies in the loop from crc_out back to crc_in, which suits a user whose
data arrives late in the cycle.

======== ===== ======= ==========================================================================
Port     Dir   Width   Description
======== ===== ======= ==========================================================================
clk      in    1
data     in    256     sampled at the clock edge
bytes    in    6       sampled with data, 0 to 32; drive 0 in idle cycles
crc_in   in    32      raw state before the word, presented in the cycle after data
crc_out  out   32      raw state after the word sampled at the last edge
======== ===== ======= ==========================================================================

- REQ-COM-030: en_crc32c_8 crc_out is the raw CRC32C state after the low ``bytes`` bytes (0 to 8)
  of data have been processed from crc_in, whatever the higher lanes hold.
- REQ-COM-031: en_crc32c_32 crc_out is the raw CRC32C state after the low ``bytes`` bytes (0 to 32)
  of data have been processed from crc_in, whatever the higher lanes hold.
- REQ-COM-032: a message fed word by word from 32'hFFFFFFFF and inverted at the end gives the
  standard CRC32C, 32'hE3069283 for the ASCII string "123456789".
- REQ-COM-033: en_crc32c_32p crc_out in cycle t + 1 equals en_crc32c_32 applied to the crc_in of
  cycle t + 1 and the data and bytes of cycle t.

GF(2^8) multiplier
------------------

en_gf_mul is a combinational multiplier in GF(2^8) with the polynomial x^8 + x^4 + x^3 + x^2 + 1
(0x11D), the field of the Reed-Solomon code.

===== ===== ===== ==================
Port  Dir   Width Description
===== ===== ===== ==================
a     in    8
b     in    8
p     out   8     a times b
===== ===== ===== ==================

- REQ-COM-040: en_gf_mul p equals the product of a and b in GF(2^8) modulo 0x11D for all 65,536
  pairs.

Arbiters
--------

Both arbiters are combinational from req to grant. The grant is one-hot, or zero when nobody
requests. A thermometer mask marks the requesters at or after the round-robin pointer. The grant
goes to the lowest masked requester or, when none is masked, to the lowest requester. When advance
is high in a cycle with a grant, the mask moves to the requesters after the granted one. The user
raises advance when the granted requester has been served, so the grant stays put while the
requester waits for a downstream ready. The mask starts at requester 0 after reset. The lowest-bit
search uses a log-depth prefix OR, so 64 requesters close 480 MHz. N must be at least 2.

en_arb_wrr adds a holder. A requester that wins and is advanced becomes the holder and keeps the
grant, while it requests, until it has been advanced its weight times. A weight of 0 acts as 1. When
the holder stops requesting, the grant returns to round-robin order after it, and its count restarts
with its next grant.

======== ===== ============= ===============================================================
Port     Dir   Width         Description
======== ===== ============= ===============================================================
clk      in    1
rst_n    in    1
req      in    N             requests, bit i for requester i
weight   in    N x WEIGHT_W  en_arb_wrr only; requester i at bits i x WEIGHT_W upwards
grant    out   N             one-hot grant
advance  in    1             the granted requester was served in this cycle
======== ===== ============= ===============================================================

- REQ-COM-050: en_arb_rr grant is one-hot or zero, is set only for a requester with req high, and is
  non-zero whenever req is non-zero.
- REQ-COM-051: en_arb_rr grants the first requester in cyclic order starting at the pointer. The
  pointer is requester 0 after reset and moves to the requester after the granted one in every
  cycle with advance high and a grant, so with every requester active and advance high in every
  cycle the grant visits 0, 1, ..., N - 1 in turn.
- REQ-COM-052: en_arb_rr grant does not change while advance is low and req does not change.
- REQ-COM-053: en_arb_wrr grant is one-hot or zero, is set only for a requester with req high, and
  is non-zero whenever req is non-zero.
- REQ-COM-054: a requester granted by en_arb_wrr keeps the grant while it requests for
  max(weight, 1) cycles with advance high, after which the pointer moves past it.
- REQ-COM-055: when the en_arb_wrr holder drops its request, the grant goes to the first requester
  after the holder in cyclic order, and the holder's count starts again at its next grant.

One-hot multiplexer
-------------------

en_onehot_mux is combinational. Its output is the OR of every input word whose select bit is set,
so it is one AND-OR level per bit and needs no encoder. A user drives it with an arbiter's grant.

====== ===== ========= ===========================================
Port   Dir   Width     Description
====== ===== ========= ===========================================
sel    in    N         one-hot or zero
data   in    N x WIDTH word i at bits i x WIDTH upwards
out    out   WIDTH     the selected word, zero when sel is zero
====== ===== ========= ===========================================

- REQ-COM-080: en_onehot_mux out equals word i of data when sel has only bit i set, and zero when
  sel is zero.

Byte packer
-----------

en_pack concatenates the valid bytes of its input words and emits them as full output words. Each
packet ends with an input word that has in_last set, and its last output word carries the
remainder with out_last set. The next packet starts in a new output word.

The packer holds a buffer of SLOTS output words, where SLOTS is 2 + ceil(max(IN_BYTES,
OUT_BYTES) / OUT_BYTES). An input word is written at the fill point through a barrel shifter,
and the lowest word leaves when it is complete or closed by in_last. A word closed by in_last rounds
the fill point up to the next word. in_ready is high while the buffer has room for one more input
word of the largest size, which depends on registered state only. With IN_BYTES at most OUT_BYTES
the packer takes one input word every cycle while the output is ready.

=========== ===== ======================== ==========================================================
Port        Dir   Width                    Description
=========== ===== ======================== ==========================================================
clk         in    1
rst_n       in    1
in_valid    in    1
in_ready    out   1
in_data     in    IN_BYTES x 8             valid bytes in the low lanes
in_bytes    in    $clog2(IN_BYTES+1)       valid bytes, 0 to IN_BYTES
in_last     in    1                        last input word of the packet
out_valid   out   1
out_ready   in    1
out_data    out   OUT_BYTES x 8            lanes at and above out_bytes are zero
out_bytes   out   $clog2(OUT_BYTES+1)      OUT_BYTES, or the remainder when out_last is set
out_last    out   1                        last output word of the packet
=========== ===== ======================== ==========================================================

OUT_BYTES must be a power of two and at least 2. IN_BYTES can be any positive number. An input
word with in_bytes zero and in_last low changes nothing. An input word with in_bytes zero and
in_last high closes the packet. When the packet's bytes end inside a word, that word becomes the
last word. When they end on a word boundary, or the packet is empty, an extra last word with
out_bytes zero is emitted.

- REQ-COM-060: en_pack emits the bytes of every packet in input order without loss or
  duplication, and never places bytes of two packets in one output word.
- REQ-COM-061: every en_pack output word has out_bytes equal to OUT_BYTES except the last word of a
  packet, whose out_bytes is the remainder (1 to OUT_BYTES). A packet closed by a zero-byte input
  word on a word boundary, or a packet without bytes, ends with a word of out_bytes zero.
- REQ-COM-062: the en_pack out_data lanes at and above out_bytes are zero.
- REQ-COM-063: with IN_BYTES at most OUT_BYTES and out_ready held high, en_pack keeps in_ready high.
- REQ-COM-064: while out_valid is high and out_ready low, en_pack keeps out_valid, out_data,
  out_bytes and out_last unchanged.

Byte realigner
--------------

en_realign takes a packet of BEAT_BYTES-wide beats whose payload starts at lane in_offset of the
first beat and ends at lane in_end - 1 of the last beat. It emits the payload with byte 0 in lane 0,
in full beats except the last, which carries the remainder. A DMA read that starts inside a 64-byte
line is the typical source.

The realigner holds one beat and joins its upper lanes with the lower lanes of the next beat. Every
first beat is held. A later beat emits one output beat. A last beat whose payload does not fit behind
the held bytes leaves a tail, which is emitted in the next cycle while the first beat of the next
packet is taken. A packet thus never gives more output beats than input beats, and back-to-back
packets stream at one beat per cycle. The output is registered, and in_ready is high when the output
register is empty or being read.

=========== ===== ======================== ==========================================================
Port        Dir   Width                    Description
=========== ===== ======================== ==========================================================
clk         in    1
rst_n       in    1
in_valid    in    1
in_ready    out   1
in_data     in    BEAT_BYTES x 8
in_offset   in    $clog2(BEAT_BYTES)       lane of payload byte 0; read on the first beat
in_last     in    1                        last beat of the packet
in_end      in    $clog2(BEAT_BYTES)+1     lanes below in_end hold payload; read on the last beat
out_valid   out   1
out_ready   in    1
out_data    out   BEAT_BYTES x 8           lanes at and above out_bytes are zero
out_bytes   out   $clog2(BEAT_BYTES)+1     BEAT_BYTES, or the remainder when out_last is set
out_last    out   1                        last beat of the packet
=========== ===== ======================== ==========================================================

The first beat of a packet is the first beat after reset or after a beat with in_last. in_end is 1
to BEAT_BYTES, and a packet of one beat has in_end above in_offset. BEAT_BYTES must be a power of
two and at least 2. The default is 64.

- REQ-COM-070: en_realign emits the payload bytes of every packet in order, byte 0 in lane 0 of the
  first output beat, without loss or duplication.
- REQ-COM-071: every en_realign output beat has out_bytes equal to BEAT_BYTES except the last beat of
  a packet, which has out_last set and out_bytes equal to the remaining bytes (1 to BEAT_BYTES).
- REQ-COM-072: the en_realign out_data lanes at and above out_bytes are zero.
- REQ-COM-073: with out_ready held high, en_realign keeps in_ready high for back-to-back packets of
  any offset and length, and emits no more beats for a packet than it took.
- REQ-COM-074: while out_valid is high and out_ready low, en_realign keeps out_valid, out_data,
  out_bytes and out_last unchanged.

Verification
------------

Each module has a bound checker in ``dv/checkers/<module>_chk.sv`` (the RAM address range, FIFO
overflow, underflow and stable output, one-hot and stable grants, reset release, and stable output
and lane rules of the packer and realigner) and a testbench in ``dv/unit/common`` registered in
``dv/unit/common/tests.txt``. The CRC32C and GF(2^8) expectations come from the Python packages
crc32c and galois. The memory, FIFO, arbiter, packer and realigner testbenches keep their own
reference models and run several parameter sets, including flop and macro builds of each memory.
