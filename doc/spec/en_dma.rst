en_dma, AXI4 manager
====================

en_dma is the only AXI4 manager of the block. It serves six read clients, three write clients and
its own scatter-gather list walker, which has one port for source lists and one for destination
lists, over one 512-bit port, with up to 64 read bursts and 64 write
bursts in flight over 16 AXI IDs. Each client stream has one fixed ID, and the responses of one ID
are matched to its bursts in issue order, so beats of different IDs may return interleaved and in
any order. The bytes of a read client's commands are packed into one stream of full 64-byte beats.
Write data is staged inside en_dma until a whole burst is present. en_dma also keeps per-job
accounting and attributes every bus error to the job that owns the burst. Requirements are
numbered ``REQ-DMA-nnn``.

Structure
---------

================= ==================================================================================
Module            Contents
================= ==================================================================================
en_dma            top level, constant AXI fields, walker and job wiring
en_dma_rd_issue   per-client command slice and burst splitter, packed-beat count, round-robin arbiter,
                  AR queue and the zero-beat source for failed jobs
en_dma_rd_buf     R capture, tag lookup, read buffer of 64 burst slots, drain queues, credits and
                  the drain arbiter
en_dma_rd_pack    per-client packing position, byte rotation, merge with the client's residue and
                  the client outputs
en_dma_wr         write command split, data staging, round-robin arbiter, AW queue, W engine and
                  B handling
en_dma_split      burst splitter shared by the read and write paths
en_dma_tagq       64 burst tags with one linked list per AXI ID
en_dma_sgl        scatter-gather list walker with two ports, the last two read clients
en_dma_job        per-job command counts and error flags
================= ==================================================================================

The read and write directions each own an en_dma_tagq. A burst takes a free tag when it is issued,
the tag holds everything needed to route its response, and the tag is appended to the list of the
burst's ID. A response always belongs to the head of its ID's list, so a lookup is two multiplexers
deep and needs no search. The free tag is searched without the tag retired in the same cycle, to
keep the lookup and the search in separate cycles, so a retired tag can be taken again two cycles
after its last response.

Parameters
----------

============ ======= ===============================================================================
Name         Default Meaning
============ ======= ===============================================================================
RD_CLIENTS   6       read clients
WR_CLIENTS   3       write clients
CREDIT_W     8       width of a credit count
RD_IDS       6,5,4,  AXI ID of each read client, client 0 in the low bits
             3,1,0
RD_CREDITS   32 each initial credit of each read client, client 0 in the low bits
WR_IDS       2,1,0   AXI ID of each write client
SGL_IDS      11,2    AXI ID of each walker port, port 0 in the low bits
WR_STAGE     32      staging depth per write client in 64-byte beats
RD_CAP       16      read bursts a client may hold in the read buffer, from issue until its last beat
                     is drained
============ ======= ===============================================================================

A burst can complete one packed beat more than it reads, so a client whose credit is below 17 gets
bursts of at most credit - 1 beats, and every credit must be at least 2. Each walker port has 64 credits
and a cap of 4 bursts of its own. en_top can add clients by widening the vectors, for example the
en_get clients with IDs 7 to 15. The descriptor selects of the read and write arbiters use the
common one-hot multiplexer ``en_onehot_mux``.

Ports
-----

Vectors are flattened with client 0 in the low bits. A read client c uses bits ``c*64 +: 64`` of
``rd_cmd_addr``, bits ``c*512 +: 512`` of ``rd_dat_data`` and so on.

Read clients
~~~~~~~~~~~~

============= === =============== ==================================================================
Port          Dir Width           Description
============= === =============== ==================================================================
rd_cmd_valid  in  RD_CLIENTS      command valid
rd_cmd_ready  out RD_CLIENTS      command accepted
rd_cmd_addr   in  RD_CLIENTS*64   first byte address, any alignment
rd_cmd_len    in  RD_CLIENTS*24   length in bytes, 1 or more
rd_cmd_job    in  RD_CLIENTS*4    owning job
rd_cmd_tagged in  RD_CLIENTS      the command belongs to rd_cmd_job
rd_cmd_eop    in  RD_CLIENTS      the command ends a packet
rd_dat_valid  out RD_CLIENTS      data beat, a pulse
rd_dat_data   out RD_CLIENTS*512  packed bytes, low lanes first
rd_dat_bytes  out RD_CLIENTS*7    valid bytes, 64 except in the last beat of a packet
rd_dat_eop    out RD_CLIENTS      last beat of a packet
rd_dat_err    out RD_CLIENTS      the beat holds bytes of a failed burst or job
rd_credit     in  RD_CLIENTS      one beat freed by the client, a pulse
============= === =============== ==================================================================

Write clients
~~~~~~~~~~~~~

============= === =============== ==================================================================
Port          Dir Width           Description
============= === =============== ==================================================================
wr_cmd_valid  in  WR_CLIENTS      command valid
wr_cmd_ready  out WR_CLIENTS      command accepted
wr_cmd_addr   in  WR_CLIENTS*64   first byte address
wr_cmd_len    in  WR_CLIENTS*13   length in bytes, 1 to 4096
wr_cmd_job    in  WR_CLIENTS*4    owning job
wr_cmd_tagged in  WR_CLIENTS      the command belongs to wr_cmd_job
wr_dat_valid  in  WR_CLIENTS      data word valid
wr_dat_ready  out WR_CLIENTS      data word accepted
wr_dat_data   in  WR_CLIENTS*256  32 bytes of the command, low bytes first
wr_dat_last   in  WR_CLIENTS      last word of the command
wr_done_valid out WR_CLIENTS      one command done, a pulse
wr_done_err   out WR_CLIENTS      the command failed
============= === =============== ==================================================================

Walker and jobs
~~~~~~~~~~~~~~~

The walker's vectors hold port 0 (source lists of en_split) in the low bits and port 1
(destination lists of en_get) above it.

================= === ===== ========================================================================
Port              Dir Width Description
================= === ===== ========================================================================
sgl_cmd_valid     in  2     list request valid
sgl_cmd_ready     out 2     list request accepted
sgl_cmd_addr      in  2*64  first entry, 16-byte aligned
sgl_cmd_cnt       in  2*16  entries, 1 or more
sgl_cmd_job       in  2*4   owning job
sgl_seg_valid     out 2     segment valid
sgl_seg_ready     in  2     segment accepted
sgl_seg_addr      out 2*64  entry bytes 0 to 7
sgl_seg_len       out 2*32  entry bytes 8 to 11
sgl_seg_last      out 2     last segment of the list
sgl_seg_err       out 2     the list could not be read
job_start_valid   in  1     a job slot is taken, a pulse
job_start_job     in  4     the job
split_short_valid in  1     a source list ended before the object, a pulse
split_short_job   in  4     the job
job_busy          out 16    the job has a command queued or a burst outstanding
job_err           out 16    the job has failed
================= === ===== ========================================================================

The ``m_axi_*`` ports are those of the interface document. ``awsize`` and ``arsize`` are 6,
``awburst`` and ``arburst`` are INCR, ``awcache`` and ``arcache`` are 4'b0011, lock and prot are
zero.

Reads
-----

Each read client has a two-entry command register slice (en_pipe) in front of its burst splitter,
and the distance from the start of the first beat to the command's last byte is added from the
slice's output register. The splitter keeps the current beat address and that distance, so a
burst is cut with one short compare. A burst covers at most 16 beats and ends at the next
4 KiB boundary or at the end of the command, and it never holds bytes of two commands. The next
stage works out how many packed beats the burst will complete. Each client keeps a packing
position, the byte lane at which its next byte will land. For a burst of n bytes the count is
floor((position + n) / 64), plus one if the burst ends a packet on a partial beat.

A client may issue a burst when a slot of the read buffer is free, the client holds fewer than
RD_CAP bursts, a tag is free and the AR queue has room. A round-robin arbiter picks one client per
cycle. The client's credit plays no part in the issue, so a slow client can keep up to RD_CAP
bursts outstanding and the read clients together reach 64. ``m_axi_rready`` is high from the first
cycle after reset, and returning data never stalls.

The read buffer holds one slot of 16 beats for every burst, 64 slots and 64 KiB in all. A burst
takes its slot at issue, and the slot number travels in its tag and in an entry of the client's
drain queue, which keeps the client's bursts in issue order with their byte range, end flags and
packed-beat count. An R beat is registered, the head tag of its ID gives the slot and the beat's
place in it, and the beat is written in the next cycle. Responses of one ID arrive in issue order
and every client has one ID, so a client's beats land in the order in which they leave. Each
client therefore counts landed and drained beats, and its next beat is in the buffer whenever the
two counts differ.

The buffer is four en_ram_sp banks of 256 x 512 bits. Beat i of slot s is placed in bank
(i + s) mod 4, so the beats of a burst and the single beats of short bursts spread over the banks.
A landing beat is always written. The drain arbiter picks, per cycle, one client whose next beat
has landed and does not sit in the bank being written, and reads that beat. Before the first beat
of a burst leaves, the client's credit must cover the burst's packed-beat count, which is then
subtracted, and the credit rises by one for every ``rd_credit`` pulse. Because the count is exact,
a client never holds more beats than its initial credit. A slot is freed when the last beat of its
burst has been read. The buffer holds the data in flight, so a credit only sets how far a client
takes beats ahead of its own consumer. A client that reads one beat per cycle at a memory latency of
L cycles needs about L / 16 + 1 bursts of cap.

Slots held by one client are freed only as that client returns credit. A client whose consumer
waits on another client's reads can therefore be held up only while other clients hold every slot.
With RD_CAP at 16, the four source streams together reach 64 slots, and any three of them leave
at least 16 slots for the fourth.

One packer serves every read client. A client's packing state is only its position and a 64-byte
residue, so the byte rotator exists once. After the buffer read, the packing stage reads and
advances the client's packing position, the next stage rotates the beat so its first byte lands at
that position, and the last merges the rotated beat with the client's residue. A beat is emitted
whenever the residue fills up, and at the end of a packet the remainder is emitted with
``rd_dat_eop``. A beat that ends a packet past a full beat emits two beats in one cycle, so every
client has one spare output register. The buffer sends at most one beat per cycle, so the spare is
always enough. When the client has credit and the bank is free, the first beat reaches ``rd_dat``
eight cycles after its R beat.

Writes
------

A write command enters two small FIFOs, one for the burst splitter and one for the data intake.
The intake counts words and builds 64-byte beats in the client's staging memory (en_ram_1r1w,
WR_STAGE beats of 512 bits). Commands of more than 32 bytes start 64-byte aligned and pair their
words low half first. A command of up to 32 bytes is one word, shifted to its offset within the
line. A word that starts a beat is taken only while a staging slot is free.

A burst is issued when all of its beats are staged, a tag is free and the AW queue has room, with
one round-robin grant per cycle. When its AW is accepted the burst enters the W queue. The W
engine reads one staged beat per cycle in W queue order and sets ``wstrb`` from the burst's first
and last byte lanes, so W follows AW order and never waits on a client. ``m_axi_bready`` is high
from the first cycle after reset. A B response pops the head tag of its ID, and the last burst of a
command raises ``wr_done_valid`` with ``wr_done_err`` set if any burst of the command had SLVERR or
DECERR, two cycles after that B response. Commands of one client complete in command order because
the client has one ID.

List walker
-----------

The walker serves source lists on port 0 and destination lists on port 1. Each port is a read
client of its own, with its own AXI ID, 64 credits and a cap of 4 bursts, so the read arbiter of
en_dma shares the AR channel and the read buffer between the two ports round robin with the other
clients. A port whose consumer stops holds only its own credits and never delays the other port's
lists.

A list command is passed to the port's read client as one read of 16 bytes per entry with eop, and
en_dma cuts it into bursts like any other read. Its entry count waits in a queue of four lists. The
port keeps bytes 0 to 11 of each entry, four entries per beat, in a store of 64 beats
(en_ram_1r1w), and returns one segment per cycle in list order through a two-entry output
register. The next beat is read from the store in the cycle the current one leaves, so even beats
of one entry keep the rate.
At a memory latency of 120 cycles one segment per cycle takes 0.25 beats per cycle and about 35
beats in flight, so the 64 credits keep both ports at one segment per cycle for entries of any
size. A beat flagged err ends the list with one segment carrying ``sgl_seg_err`` and
``sgl_seg_last``, and the rest of the list is dropped. The read error itself marks the job.

Jobs and errors
---------------

``job_start`` clears the job's error flag and its command count. Every accepted tagged command
counts once, and the count drops when the last beat of a read command leaves en_dma or a write
command completes. ``job_busy`` is set while the count is not zero, from the cycle after a command
is accepted.

SLVERR or DECERR on a tagged burst, or a ``split_short`` pulse, sets the job's error flag until the
next ``job_start``. Untagged commands never mark a job. From then on en_dma issues no burst of the
failed job on the bus. Once the client's ID has nothing outstanding, a read burst of the job is
served locally with zero beats flagged err, through the same tags, slots and packing and under the
same credit rule, so the client sees the same beat count and eop as with real data. The arbiter issues
no read burst while local beats are pending, so R gaps appear for them. A write burst of the job
waits for its staged data and for its ID to have nothing outstanding, skips its staged beats and
completes its command with err. Data returned with an error response is replaced by zeros and
flagged err.

Memories
--------

Storage that is read one entry at a time sits behind the RAM wrappers, which keep an array of up to
4,096 bits in flops and map a larger one to the PDK's macros. Flops are used directly only where
logic reads every entry in every cycle, or where an entry is read in the cycle its index is known.

=============== ================================ ===================================================
Memory          Size                             Implementation
=============== ================================ ===================================================
write staging   3 x 32 x 512 bits                en_ram_1r1w, one per write client
read buffer     64 x 16 x 512 bits               4 x en_ram_sp (8 x fakeram7_256x256)
beat errors     64 x 16 x 1 bit                  en_ram_1r1w (flops inside the wrapper)
read residue    clients x 512 bits               en_ram_1r1w, flops for the 8 clients of the unit,
                                                 fakeregfile_64x64 for the 12 of en_top
walker beats    2 x 64 x 386 bits                en_ram_1r1w (14 x fakeregfile_64x64)
drain queues    6 x 16 x 35 bits, 2 x 4 x 35     en_fifo (flops), the head of every queue is read
                                                 by the drain arbiter in every cycle
burst tags      2 x 64 entries                   flops, the head tag of an ID is read in the cycle
                                                 its response arrives
=============== ================================ ===================================================

The residue of a client is read one stage before the merge and written at the merge. When the next
beat of the same client follows directly, the read misses that write, so the written residue is
kept in a register and used in its place.

Requirements
------------

- REQ-DMA-001: every burst is INCR with 64-byte beats, at most 16 beats, beat-aligned, and never
  crosses a 4 KiB boundary.
- REQ-DMA-002: at most 64 read bursts and 64 write bursts are outstanding at any time.
- REQ-DMA-003: ``m_axi_rready`` and ``m_axi_bready`` are high in every cycle after the first
  cycle out of reset.
- REQ-DMA-004: every burst of read client c uses ID ``RD_IDS[c]``, every burst of walker port p
  uses ``SGL_IDS[p]`` and every burst of write client c uses ``WR_IDS[c]``.
- REQ-DMA-005: responses of one ID are matched to its bursts in issue order, and beats of different
  IDs may arrive interleaved and in any order.
- REQ-DMA-006: a read client never holds more beats than its initial credit plus the credits it
  has returned.
- REQ-DMA-007: an AW is issued only when every beat of its burst is staged, and the W beats follow
  the accepted AWs in order, with wlast on the last beat of each burst.
- REQ-DMA-008: AR, AW and W hold their payload while valid is high and ready low.
- REQ-DMA-010: the bytes of a read client's commands arrive in command order, packed into 64-byte
  beats, with every beat full except the last beat of a packet, whose ``rd_dat_bytes`` gives the
  remainder and which has ``rd_dat_eop`` set.
- REQ-DMA-011: read commands start and end at any byte and have lengths of 1 to 2^24 - 1 bytes.
- REQ-DMA-012: with no error, every byte of ``rd_dat`` equals the memory byte at its address.
- REQ-DMA-013: with a fixed memory latency of 120 cycles and no stalls, one client reading 16 KiB
  commands receives at least 0.9 beats per cycle.
- REQ-DMA-014: with a fixed memory latency of 120 cycles and no stalls, two write clients streaming
  4 KiB commands reach at least 0.85 W beats per cycle while the reads of REQ-DMA-013 run.
- REQ-DMA-015: a read burst is issued whenever a buffer slot and a tag are free and its client holds
  fewer than RD_CAP bursts, whatever the client's credit, so read clients that consume slowly reach
  64 read bursts outstanding at a memory latency of 400 cycles.
- REQ-DMA-016: a read client that returns no credit holds at most RD_CAP slots, and the reads of the
  other clients and the walker complete meanwhile.
- REQ-DMA-020: a write of more than 32 bytes starting 64-byte aligned, or of up to 32 bytes inside
  one 64-byte line, writes exactly its bytes, and ``wstrb`` is clear on every other lane.
- REQ-DMA-021: ``wr_done_valid`` pulses once per write command, in command order per client, and
  only after the B responses of all bursts of the command.
- REQ-DMA-022: ``wr_done_err`` is set when a burst of the command had SLVERR or DECERR and clear for
  a command of a job that has not failed and whose bursts all had OKAY.
- REQ-DMA-023: W beats never precede their AW.
- REQ-DMA-030: the walker returns one segment per list entry in list order, with the entry's
  address and length and ``sgl_seg_last`` on the last entry.
- REQ-DMA-031: when a list cannot be read, the walker returns one segment with ``sgl_seg_err`` and
  ``sgl_seg_last`` set, after any good segments before it, and the job fails.
- REQ-DMA-032: the two walker ports are independent. While the consumer of port 0 accepts no
  segment, the lists of port 1 complete.
- REQ-DMA-033: with a fixed memory latency of 120 cycles, no stalls and segments always accepted,
  each walker port returns at least 0.95 segments per cycle over a run of long lists, with both
  ports busy at once, whatever the entries' lengths.
- REQ-DMA-040: ``job_start`` clears the job's error flag and its command count.
- REQ-DMA-041: ``job_busy`` is set in the cycle after a tagged command is accepted, stays set while
  any write command of the job has not completed, and is clear once the job has no command left.
- REQ-DMA-042: ``job_err`` is set by SLVERR or DECERR on a burst of a tagged command of the job, or
  by ``split_short``, and stays set until ``job_start``.
- REQ-DMA-043: an error marks only the job that owns the burst, and a command with tagged clear
  never marks a job.
- REQ-DMA-044: after a job fails, its read commands deliver the same beat count, bytes and eop as
  real data, with zero bytes where no real data was read and err set on each beat that holds them.
- REQ-DMA-045: after a job fails, its write commands take all their data and complete with
  ``wr_done_err`` without a write on the bus.
- REQ-DMA-050: every client stream follows the valid and ready rules of the architecture, and
  ``sgl_seg`` holds its payload while valid is high and ready low.

Verification
------------

The testbench in ``dv/unit/en_dma`` drives all clients and both walker ports against a
behavioural AXI4 memory with a configurable latency, random ready deassertion, out-of-order responses across IDs
with interleaved beats, and SLVERR and DECERR by address range. It checks every byte against the
memory model, every burst for length, alignment, 4 KiB crossing and the outstanding limits, and the
final error flag of every job. The checker ``en_dma_chk`` binds the handshake, burst shape, credit,
order and busy rules as assertions, ``en_dma_tagq_chk`` compares every tag lookup with a
reference queue per ID, and ``en_dma_rd_buf_chk`` checks that a slot is taken only while free and
freed only while taken, that busy slots match the bursts in the drain queues, and that no bank is
read and written in one cycle.

============ ============================================================================
Test         Scenario
============ ============================================================================
random       all clients, latency 10 to 60 cycles, 20% stalls, errors on three jobs
errors       as random with many more error commands and a short list
clean        no errors, every beat and completion must be clean
small        commands of 1 to 80 bytes, many packets and small writes
perf         latency 120, no stalls, REQ-DMA-013 and REQ-DMA-014
slow         latency 100 to 220 cycles, 40% stalls, slow credit return
fast         latency 1 to 4 cycles, no stalls
deep         latency 300 to 500 cycles with small commands, so 64 reads and 64 writes are in flight
slots        latency 400, 16 KiB reads on every client, 30% credit return, fails below 64 reads
             outstanding (REQ-DMA-015)
hold         as slots, with client 3 returning no credit for 150,000 cycles, by which time every
             other client and the walker must have all their data (REQ-DMA-016)
sgl_contend  both walker ports alone, eight lists of 300 entries each, latency 120, segments
             always accepted, at least 0.95 segments per cycle on each port (REQ-DMA-033)
sgl_hold     as sgl_contend, with port 0 accepting nothing for 20,000 cycles, by which time
             port 1 must have all its lists (REQ-DMA-032)
sgl_small16  port 1 alone, eight lists of 512 entries of 16 bytes, at least 0.95 segments per
             cycle (REQ-DMA-033)
sgl_small1   as sgl_small16 with entries of 1 byte
============ ============================================================================

Under ``make coverage`` these tests take every line and every branch of ``rtl/en_dma``.

The proof in ``formal/en_dma`` runs en_dma_tagq with 4 tags, 2 IDs and 1-bit data. One ID and
one position in its push order are chosen freely in the reset cycle, and only the burst pushed
there carries a one. Every retired burst must carry a one exactly when it is that burst and every
burst pushed before it on the same ID has left, so each ID returns its bursts to their owners in
order. The proof also shows that a list is live exactly while its ID has bursts outstanding and
that no tag is lost or counted twice. Invariants that tie the linked lists to the outstanding
counts make the property inductive, and ``en_dma.sby`` proves it by k-induction with depth 4,
which holds for traces of any length. ``en_dma_cover.sby`` reaches the retirement of the sixth
burst of an ID, after the tags have wrapped, within 24 cycles.
