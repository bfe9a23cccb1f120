en_get
======

en_get serves GET, SCRUB and MIGRATE. It is built from a control part, ``en_get_ctl``, which reads
the placement record, checks the shards, drives the rebuild and check roles of en_rs and produces
the stored object, and an output part, ``en_get_out``, which parses the blocks, feeds the
decompressors and writes the destination. Between them ``en_get_arc`` passes the stored object
through the archive decoder en_hfd, which gives archive blocks back in their LZ4 or raw form.
``en_get`` only instantiates the three and passes their ports through. Requirements are numbered ``REQ-GET-nnn``: the calls document holds 001 to 031,
this document 040 to 099 for the control part and 100 upwards for the output part.

=============== ==================================================================================
Module          Contents
=============== ==================================================================================
en_get          wrapper, the three parts and the gjob, gstr and gend streams between them
en_get_arc      en_hfd, the tier format of each MIGRATE, the split of its output into ``gstr``
                and ``mobj``, the clen of ``mobj`` and the hold on ``mgo``
en_get_ctl      control part: its sub-units, the decode queues, the decoder busy count, row drop
en_get_ctl_slot slot table: flags, request and record fields, handles and CRCs, ``gprof_busy``
en_get_ctl_rec  request intake, record fetch on read client 7 and record check
en_get_ctl_ver  verify pass: shard and unit walk on read client 8, shard CRCs at 64 bytes per cycle
en_get_ctl_fin  verify result stage: erasure set, plan request, survivor set, ``madm`` and
                ``mres``
en_get_plan     repair plan: the parity rows and survivor set of one erasure set at a time
en_get_ctl_pha  decode phase A: stripe walk, survivor reads on read client 9, ``dec_cmd`` and
                ``dec_dat``
en_get_ctl_phb  decode phase B: data unit walk, reads on read client 10, rebuilt rows, ``gjob`` and
                ``gstr``, rebuilt-shard CRCs, scrub results and report writes
en_get_ctl_cpl  completion register, ``mgo`` and the migrate busy flag
en_get_out      output part (see its own section)
=============== ==================================================================================

Ports
-----

Every stream follows the handshake rules of the architecture document, and its fields are those of
the section "Read path" there. The DMA clients follow the client protocol of en_dma.

=================== ===== =========================================================================
Port group          Dir   Use
=================== ===== =========================================================================
gadm                in    requests from en_host
gcpl                out   completions to en_host
gprof_busy          out   profiles in use by a read-path job, ORed with the vector of en_tier
prof_cfg_k, _m, _l, in    profile configuration from en_rs
_valid
prof_support        in    [511:0] supports of the parity rows of every profile from en_rs, row r
                          of profile c at bits 64c + 16r + 15 : 64c + 16r
dec_busy            out   the decoder role of en_rs has a job in progress
enc_borrow          in    the encoder role holds bank 1
dec_cmd, dec_dat    out   stripe commands and columns to en_rs
dec_par, dec_chk    in    rebuilt rows and check results from en_rs
dec_solve           in    valid, singular: setup result of every ``dec_cmd``
madm, mres          both  MIGRATE admission to en_tier and its result, with ``mres_fmt``, the
                          format of the new tier
mobj                out   the object of a MIGRATE after en_hfd, to en_hfc
mgo                 out   job, ok: the rebuilt-shard CRCs of a MIGRATE are known and en_hfd has
                          passed its object
mdone               in    job, ok, clen: en_stripe has written the new shards and record
mig_busy            out   a MIGRATE is in flight, ORed into ``enc_busy`` of en_rs
rec_*               both  read client 7 (ID 7), record fetch
ver_*               both  read client 8 (ID 8), verify pass
pha_*               both  read client 9 (ID 9), decode phase A
phb_*               both  read client 10 (ID 10), decode phase B
list_*              both  port 1 of the en_dma list walker (ID 11), destination list, output part
dst_*               both  write client 3 (ID 3), destination writes, output part
rpt_*               both  write client 4 (ID 4), scrub report entries
lblk, ldin, ldout   both  the two en_lzd instances, output part
job_err             in    failed jobs of en_dma
hfd_busy            out   [2:0] activity of en_hfd, read in ARC_BUSY of en_host
=================== ===== =========================================================================

``madm`` carries ``madm_rec[63:0]`` beside the fields of the architecture document, the aux
address where the new record of a MIGRATE is written, which en_tier passes on in ``wplan``.
``mgo`` and ``mdone`` are valid/ready streams, and ``mdone_ready`` is always high.

Control part
------------

Requests and slots
~~~~~~~~~~~~~~~~~~

The control part holds two job slots. A slot keeps the request fields, the record (version, profile,
k, m, l, tier, pool, unit, len, clen, 20 handles and 20 CRCs), the erasure and survivor sets and the
status flags of one job, from its intake until its completion is loaded into the output register.
``gadm_ready`` is high while the record stage is idle and a slot is free. A request with an unknown
opcode, a record address that is not 64-byte aligned, a SCRUB whose report address is not 16-byte
aligned or a MIGRATE whose new record address is not 64-byte aligned completes INVALID at once with
no memory access.

With two slots, the verify pass of a job runs while the previous job decodes, and its first
phase A starts while the previous job is still in its last phase B. The next record fetch waits
for the completion of the older of the two jobs.

Record fetch and check
~~~~~~~~~~~~~~~~~~~~~~

The record is read as one 320-byte command with eop on read client 7, and its five beats are
written into the slot as they arrive. From the intake until then, the job holds every bit of
``gprof_busy``, because its profile is not known yet. The slot then marks only the record's
profile, and two cycles later compares the record with the profile configuration. The wait makes a
coefficient write that races the check either visible to the compare or refused by en_rs. The GET
and SCRUB record checks are:

- version is 1,
- k is 1 to 16 and m is at most 4,
- the unit code is 0, 1 or 2,
- len and clen are not 0 and below 2^32,
- the profile is below 8, valid, and its configured k, m and l equal the record's (bytes 2, 3
  and 33).

A failed check completes INVALID and the job makes no other memory access. An error beat or a
``job_err`` of the job completes DMA_ERROR with the placement fields zero.

Verify pass
~~~~~~~~~~~

The verify walker takes the shards in index order and skips those named in the erase mask. A SCRUB
of a profile without parity runs the verify pass over every shard, and a SCRUB with parity skips it
and takes its shard CRCs in phase A instead. For each shard it issues one read command per unit, stripe by stripe, at the handle
plus s * U. Unit lengths follow the shard layout of the interface document. With rem the bytes of
the object from the unit's first byte on, a unit holds U bytes when rem >= U, ceil64(rem) bytes
when 0 < rem < U, and nothing otherwise. Parity units take the length of data unit 0 of their
stripe. Every command is a whole number of 64-byte beats and carries eop, so a beat never holds
bytes of two units.

A shard's CRC32C is computed over its beats at one beat per cycle, from two 32-byte folds and one
64-byte state advance. The shard index and a last-unit flag of each command go into a 32-entry
queue, which the data side pops at each eop. A shard without bytes is not read and has the CRC
0. A shard whose CRC differs from the record fails.

When every unit has returned, the verify pass holds its result until the verify result stage is
idle and takes it. The erasure set E is the named shards below k + m together with the failed
shards. The job completes DMA_ERROR when any verify beat carried err or ``job_err`` of the
job is set, and a GET completes UNRECOVERABLE when E holds more than m shards. Otherwise a GET or
MIGRATE whose E holds a data shard asks en_get_plan for its repair plan (see Repair plan below),
with the record's k, m and l and the four rows of its profile's ``prof_support``, and a plan with
too few rows completes it UNRECOVERABLE in the same way. The plan's survivor set is written to the
slot, and it is empty when E holds no data shard. ``prof_support`` is decoded in en_rs from its
coefficient flops and crosses the chip, so the stage selects the 64 bits of the job's profile and
registers them in its first cycle, before the request. The profile has been busy since the record
check, so the registered rows cannot go stale. The job then enters the phase B queue, and also
the phase A queue when it uses en_rs. A GET uses en_rs when E holds a data shard, a SCRUB when m is
not 0.

Repair plan
~~~~~~~~~~~

``en_get_plan`` computes the repair plan of the interface document ("Locally repairable codes")
for one erasure set at a time, the final E of a job or the E0 of an early pass. Both sides are
valid/ready streams.

================== ===== ===== ===================================================================
Port               Dir   Width Use
================== ===== ===== ===================================================================
clk, rst_n         in    1     clock and asynchronous reset, active low
plan_valid         in    1     request
plan_ready         out   1     high while the unit holds no plan
plan_k             in    5     k, 1 to 16
plan_m             in    3     m, 0 to 4
plan_l             in    3     l, 0 to plan_m
plan_support       in    64    support of row r at bits 16r + 15 : 16r, masked to shards below
                               plan_k by en_rs
plan_erased        in    20    E, no bit at or above plan_k + plan_m
res_valid          out   1     result
res_ready          in    1
res_unrecoverable  out   1     step 2 found fewer rows than erased data shards left
res_rows           out   4     bit r set for each chosen parity row
res_survivors      out   20    the survivor set of step 3, shards numbered as in E
================== ===== ===== ===================================================================

The request fields are sampled at the request handshake. The unit holds one plan at a time, so a
request is taken only after the previous result has been taken. The result is given at most 40
cycles after the request handshake and stays unchanged until it is taken. With
``res_unrecoverable`` set, ``res_rows`` and ``res_survivors`` are zero. When E holds no data shard
the plan has no row and an empty survivor set. The support of a row at or above plan_m is never
read. The plan is computed in register stages or in steps of one cycle, from flops only, so that
no step limits the clock of 480 MHz.

The unit registers the request at the handshake and steps through the plan in a fixed schedule,
so every result takes the same time. Cycle 0 below is the cycle of the request handshake.

========= ======== ==========================================================================
Cycle     State    Work
========= ======== ==========================================================================
1         load     E below k gives the erased data shards, the supports are masked to the
                   shards below k and the rows below m, and a row is usable when it is below m
                   and its parity shard k + r is outside E
2 to 5    local    step 1 for rows 0 to 3, one per cycle, with the erased data shards 4r to
                   4r + 3 added to the count of shards left and one taken off for each row
                   chosen, so the count is complete at the end of cycle 5
6 to 9    solve    step 2 for the rows l to m - 1, then 0 to l - 1, one per cycle, while the
                   count of shards left is not zero
10        done     the result registers take the survivor set of step 3, or the
                   unrecoverable flag with zero rows and survivors when shards are left
11 on     result   ``res_valid`` is high until ``res_ready``
========= ======== ==========================================================================

A row chosen in either step adds its support to a union, and the survivor set is that union less
E together with the chosen rows shifted up by k. Step 1 keeps the erased shards repaired so far,
so a local row whose single erased shard is already repaired by a lower row is not chosen. The
asynchronous reset clears the state and the step count, and the other registers are loaded before
they are read. ``make synth TOP=en_get_plan TOP_F=rtl/en_get.f SYNTH_KEEP=`` synthesizes the unit
alone at the slow corner into 1,114 cells, 256 of them registers, and meets the 2,083 ps clock
with 245 ps to spare by the estimate of the layout. The latest path runs from the state register
to the ``plan_ready`` port, and the longest path between registers, from the step count through
the count of shards left, has 470 ps of slack. ``SYNTH_KEEP=`` is needed because the filelist
also names en_get and en_hfd, which synthesis would otherwise try to keep as units.

With the unit in en_get_ctl, ``make synth TOP=en_get TOP_F=rtl/en_get.f`` synthesizes en_get alone,
with en_hfd kept, into 255,120 cells (119,714 of them and 25,995 registers in en_get) and meets the
clock with 48 ps to spare by the estimate. The latest path runs from the phase B address register
to the ``phb_cmd_addr`` port and is not changed by the plan. The state before the integration gives
118,567 cells and 25,688 registers in en_get and 61 ps. A run before the last change to the
verify result stage (a ready check that could never fail, now removed) gave 68 ps with its latest
path in en_hfd, so the figure moves by some 20 ps between such runs. ``make synth TOP=en_get_ctl
TOP_F=rtl/en_get.f SYNTH_KEEP=`` meets the clock with 77 ps for the control part alone (45 ps
before), where the worst path between registers (88 ps, phase A) and the worst from an input
(127 ps, ``rpt_done_valid``) leave every path of the plan request and of the ``prof_support``
register with more. The layout of en_get was not run again.

Decode phase A
~~~~~~~~~~~~~~

Phase A takes the jobs that use en_rs in order. Before its first stripe it counts the job into the
decoder busy count, which raises ``dec_busy`` in the next cycle, and it starts only once
``dec_busy`` is high and ``enc_borrow`` is low. ``dec_busy`` falls when phase B has taken the last
row or check result of every such job.

For every stripe the walker visits the shards in index order up to the highest survivor and pushes
one column entry for each survivor (every shard for SCRUB) into an 8-entry column queue, together
with a read command of the unit's bytes when the unit is not empty. The first column of a stripe
carries the ``dec_cmd`` fields: ``check``, the profile, the data shards of E in ``erase`` (0 for
SCRUB) and the survivor set in ``surv`` (all k + m shards for SCRUB). The emitter sends ``dec_cmd`` and then the column,
``words`` words long, where ``words`` is the length of data unit 0 of the stripe in 32-byte words.
Word w of a column is half w mod 2 of the unit's beat w / 2 while w is below the unit's length, and
zero beyond it. ``last`` marks the final word of the final column. Beats wait in a 128-beat queue
(en_fifo on en_ram_1r1w), and a credit is returned for every beat taken from it.

The phase A walker runs ahead of phase B by as many stripes as en_rs accepts, so the next stripe
fills the free bank while the current one drains, within a job and across jobs.

The erasure and survivor sets are read from the slot in the first cycle after a job enters phase
A (or starts again), before the wait for ``dec_busy`` and ``enc_borrow``, and are held for the
whole job. A verify result that rewrites them during that wait therefore leaves an early stripe
on E0.

In a check job every column word that holds unit bytes also enters the CRC32C register of its
shard, through one en_crc32c_32p and 20 registers. When the job's last column has left, the
emitter pauses for 22 cycles, compares every register with the record and reports the failing
shards to the slot. Shards that are empty or unused keep the initial value, which matches the
record's 0.

Early phase A
~~~~~~~~~~~~~

A GET whose named erasures include a data shard can start phase A before its verify pass ends.
When the verify pass starts such a job while phase A, phase B and both decode queues are empty and
no rows wait to be dropped, the verify result stage first runs an early pass of the job with no
failed shards: it builds E0 (the named shards below k + m), takes the repair plan of E0 from
en_get_plan and writes E0 and the plan's survivor set to the slot. If E0 holds a data shard and no
more than m shards and its plan has enough rows, phase A takes the job at once, counts it into the
decoder busy count and sends stripe 0 on E0. It then holds before stripe 1 until the verify result
is known. The early pass takes 3 cycles beside the plan, so at most 43 cycles (14 with the fixed
schedule of en_get_plan), and a verify result that arrives meanwhile waits for it.

The verify result then decides the early stripe:

============================ ================================================================
Verify result                Early stripe
============================ ================================================================
no failed shard              kept. Phase A goes on with stripe 1 and phase B takes the rows
                             of stripe 0 as usual.
failed shards, E <= m        stale. Phase A starts again at stripe 0 on E, and the rows of the
                             early stripe are dropped.
DMA_ERROR or UNRECOVERABLE   stale. Phase A ends the job after stripe 0, the rows are dropped
                             and the job leaves the decoder busy count after the last of them.
============================ ================================================================

The job is pushed into the phase A queue with a redo flag that is set when the verify pass
found a failed shard, and phase A reads the flag when it takes its held job. An early stripe is
always sent to its end, because en_rs has no way to cancel a stripe. The rows of a stale stripe,
one row for every data shard of E0, are dropped in front of phase B while phase B is idle, and
phase B starts no job until they are gone. Because the decode side was empty when the early
stripe started, these rows are the next ones that en_rs returns. A slot whose early stripe is
still in phase A does not complete, so its fields stay in place until the stripe has been read.

Phase B takes a job only after its verify result, so nothing of an early job reaches ``gjob``,
``gstr`` or the destination before its verify pass has ended.

Decode phase B
~~~~~~~~~~~~~~

Phase B takes every job that passed its verify pass, in order. A GET first sends ``gjob``. For
every stripe the walker then visits the data shards in index order and pushes one entry into an
8-entry unit queue:

- a read of the unit on client 10 when the shard is not in E and the unit is not empty,
- a rebuilt unit when the shard is in E, with the unit's length and ``words``.

Rebuilt units take their row from ``dec_par``, one row per erased data shard in shard order, and
keep only the words below the unit's length. The kept words enter the CRC32C of the shard, one
register for each of the up to four rebuilt shards, through en_crc32c_32p. After the job's last
stripe every rebuilt shard's CRC is compared with the record, and a mismatch makes the job
DATA_CORRUPT.

Every emitted word counts down clen. A word goes to ``gstr`` with 32 bytes while more than 32
bytes remain, with the remainder and ``last`` when 32 bytes or fewer remain, and padding after the
end is dropped. The phase B walker starts a job only when the previous job has left the emitter,
so ``gjob`` and ``gstr`` follow one job at a time.

en_rs ends the setup of every command with one ``dec_solve_valid`` pulse before it takes the next
command, so the pulse is credited to the slot of the last ``dec_cmd``, which sets the slot's solved
flag and, with ``dec_singular``, its singular flag. The slot travels with the command through the
column queue, because the phase A walker may already have started the next job. A GET that uses
en_rs waits before its ``gjob`` until its first stripe on the final erasure set is solved. Every
stripe of a job has the same erasure pattern, so that result holds for the whole job.

The result of an early stripe is held until the verify pass ends. It is credited when the final
erasure set equals the named one, and dropped when stripe 0 is sent again or the job completes
DMA_ERROR or UNRECOVERABLE, so a stale result never makes a job SINGULAR nor releases its
``gjob``. After a singular result the GET sends no ``gjob``, and phase B
still takes its survivor reads and its rows, which en_rs sends as zeros, but drops every word, so
the output part neither reads the destination list nor writes the destination.

SCRUB
~~~~~

A SCRUB has no ``gjob``. Phase B pushes one check entry per stripe, and the emitter takes one
``dec_chk`` result for each. A stripe with a non-zero ``bad`` is counted, and while the count before
it is below auxlen a 16-byte report entry (stripe index, bad rows, zero) is written at
aux + 16 * n on write client 4. The job ends when every report write has its ``rpt_done``, and a
``rpt_done_err`` makes it DMA_ERROR. The per-shard CRC mask comes from phase A, or from the verify
pass for a profile without parity. A SCRUB therefore reads every unit once.

MIGRATE
~~~~~~~

A MIGRATE runs the record fetch, the record check, the verify pass and the repair plan of a GET.
DMA_ERROR and UNRECOVERABLE complete there, before anything is allocated. Otherwise the verify
result stage sends ``madm`` with the record's policy, len, ctime, clen, tier and format (byte 32)
and the aux address, and waits for ``mres``. en_tier sizes a MIGRATE of the archive format by len,
because decoding can lengthen it. A result other than OK completes with that status and nothing is
written. For UNCHANGED the completion carries the record's placement, and for the other refusals the
placement fields are zero.

After an OK result en_tier has already planned the new object in en_hfc and en_stripe. The job
then decodes as a GET, with phase A whenever E holds a data shard, but phase B sends the object
to en_hfd as a MIGRATE and no ``gjob`` is sent. When phase B has checked the rebuilt shards,
``mgo`` is loaded with the job and ``ok``, which is clear after a rebuilt CRC mismatch, a singular
matrix or a DMA error of the job, so en_stripe writes no record and returns the new buffers. The
job completes after ``mdone`` with ``rel`` set. It is OK with the new tier, profile, unit and
pool, k' and m' in bytes 16 and 17 of ``result``, E in bits 51:32 and the clen of ``mdone`` when
``mdone_ok`` is set. Otherwise it is DMA_ERROR when the job has a DMA error, SINGULAR after a
singular matrix, and DATA_CORRUPT otherwise.

A MIGRATE never leaves en_hfc waiting for an object. Its ``madm`` is sent, and en_tier therefore
plans it, only after a verify pass with at most m erasures and no DMA error (REQ-GET-053), and
after an OK ``mres`` the whole object is always streamed, whatever happens to the job later
(REQ-GET-054). A MIGRATE that ends in its verify pass is never planned.

``mig_busy`` is high from the intake of a MIGRATE until its completion has been taken, and it also
holds ``dec_busy`` high, so that each role of en_rs keeps to its own bank for the whole MIGRATE.

Completion
~~~~~~~~~~

A slot is ready to complete when it ended early (INVALID, DMA_ERROR, UNRECOVERABLE, a refused
MIGRATE), when a SCRUB has finished phase B and has its CRC mask, when a GET has finished phase B
and received ``gend`` (or was singular, which has no ``gend``), or when a MIGRATE has finished phase B and received ``mdone``. The ready slot is
loaded into the ``gcpl`` output register and freed in the same cycle. The status is the first that
applies of:

=============== ======================================================================
Status          Cause
=============== ======================================================================
INVALID         opcode, record address or record check
DMA_ERROR       ``job_err`` of the job, an err beat of the record or verify reads,
                ``gend`` with DMA_ERROR, or a failed report write
UNRECOVERABLE   more than m shards in E
SINGULAR        a ``dec_solve`` result with ``dec_singular`` set
DATA_CORRUPT    a rebuilt shard CRC mismatch or ``gend`` with DATA_CORRUPT
OK              none of the above
=============== ======================================================================

``gcpl`` carries the record's tier, profile, unit, pool, clen and len once the record has passed its
check, and zero otherwise. An OK MIGRATE carries the clen of ``mdone`` instead, the stored length of
its new placement. ``result`` holds E in bits 19:0 for a GET and the survivor set of its plan in
bits 51:32, which is zero when E holds no data shard and for INVALID and UNRECOVERABLE. For a SCRUB
it holds the failing stripe count saturated at 65535 in bits 15:0, the overflow flag (count above
auxlen) in bit 16 and the CRC mask in bits 51:32. The fields of a MIGRATE are those of the section
above, and ``rel`` is set only for a MIGRATE that took buffers.

Read credits
~~~~~~~~~~~~

en_top sets the initial credits of the read clients with the en_dma parameter ``RD_CREDITS``.
Phase A and phase B buffer their beats, so their credit must not exceed the 128-beat queue. The
record and verify clients take every beat in the cycle it arrives.

====== ================= ======================= ============================================
Client User              Credit                  Reason
====== ================= ======================= ============================================
7      record fetch      at least 2, 8 suggested five beats per record
8      verify pass       160                     one beat per cycle at 120 cycles of latency
9      phase A           128 at most             a word per cycle for 16-beat bursts in flight
10     phase B           128 at most             as phase A
====== ================= ======================= ============================================

Sub-units
~~~~~~~~~

The slot table ``en_get_ctl_slot`` holds every slot register and is written only through the
event groups below, each from one sub-unit. Within a cycle the events are applied in the order of
the table, so a later row wins on the same flag. The table shows every flag as a two-bit vector
and every field as one bus with slot 1 above slot 0 (``tab_k[15:8]`` is k of slot 1), and each
sub-unit reads the fields of its own slot, which ``en_get_ctl`` selects with the slot index that
the sub-unit shows. Handles and CRCs are read through six lookup indices, each
{slot, shard}.

=========== ================ ========================================================================
Group       Source           Effect on the slot table
=========== ================ ========================================================================
cpl_load    en_get_ctl_cpl   frees the completing slot
open        en_get_ctl_rec   fills the free slot (lowest first) from ``gadm`` and clears its flags
rec_beat    en_get_ctl_rec   writes the record beat ``rec_beat_index`` into the slot, err sets DMA
rec_busy    en_get_ctl_rec   marks the record's profile busy and drops the unknown-profile flag
rec_check   en_get_ctl_rec   DMA_ERROR or INVALID and ready, or record accepted
fin_eval    en_get_ctl_fin   E, the verify fail mask and the survivor set of the plan, DMA_ERROR
                             or UNRECOVERABLE and ready (an early pass writes E0 and the plan of
                             E0 and sets no flag). A job with a plan is written when the plan's
                             result arrives, any other job in the cycle after its E is built
mask        en_get_ctl_pha   the CRC mask of a check job
fin_push    en_get_ctl_fin   the job entered the decode queues, whether it uses en_rs
fin_mres    en_get_ctl_fin   ``mres`` fields, and refused MIGRATEs become ready
mgo_load    en_get_ctl_cpl   clears the pending ``mgo``
mdone       port             re-stripe done and its ok flag
solve       en_get_ctl       setup result of en_rs: solved, and singular with ``dec_singular``
done        en_get_ctl_phb   phase B finished, with corrupt, err and the scrub count
gend        port             output part finished, with its status
=========== ================ ========================================================================

The record stage shows its slot and raises ``push_valid`` after a good record check, with
``push_bypass`` for a SCRUB with parity. ``en_get_ctl`` returns ``push_ready`` when the verify
result stage is idle, the verify pass can start and no verify result arrives in the same cycle.
The push then starts either the verify pass or, for the bypass, the verify result stage directly.
The verify result stage shows ``idle``, takes the verify pass result when idle and pushes the job
into the phase B queue, and into the phase A queue with the redo flag when it uses en_rs. Its
``early_go`` pulse hands a job to phase A before the verify result (see Early phase A). The
completion unit picks the lowest ready slot, loads ``gcpl`` and frees the slot in the same cycle,
and loads ``mgo`` for the lowest slot whose phase B of a MIGRATE has finished.

Requirements
~~~~~~~~~~~~

- REQ-GET-040: the record is read as one 320-byte command on read client 7 before any shard read.
  A failed record check completes INVALID with no other memory access, and MIGRATE and unknown
  opcodes complete INVALID with no memory access.
- REQ-GET-041: every bit of ``gprof_busy`` is set from the cycle after the intake of a request
  that reads a record until its record has arrived, and the record's profile bit is set at least
  two cycles before the profile configuration is compared and stays set until the completion is
  loaded.
- REQ-GET-042: the verify pass of a GET reads every shard not named in the erase mask in commands
  of whole units, and compares the CRC32C of exactly the shard's length with the record. E is the
  named shards below k + m and the failed shards.
- REQ-GET-043: a GET with more than m shards in E completes UNRECOVERABLE with no ``gjob``, no
  decode read and no ``dec_cmd``.
- REQ-GET-044: a GET sends ``gjob`` and then exactly clen bytes on ``gstr`` in object order, full
  32-byte words except the last, which carries ``last``.
- REQ-GET-045: for a GET with a data shard in E, every stripe sends ``dec_cmd`` with the data
  shards of E and the survivor set of its repair plan, which for a Cauchy profile with l = 0 is the
  k lowest-index shards outside E, followed by the survivor columns in shard order, each exactly
  ``words`` words long with zero words past the unit's end.
- REQ-GET-046: rebuilt rows are taken in shard order, the words past the unit's length are
  dropped, and the CRC32C of every rebuilt shard is compared with the record. A mismatch completes
  DATA_CORRUPT.
- REQ-GET-047: phase A of a stripe, including the first stripe of the next job, proceeds while
  phase B drains the previous stripe, and the verify pass of the next job proceeds while the
  current job decodes.
- REQ-GET-048: ``dec_busy`` is high from before the first ``dec_cmd`` of a job that uses en_rs
  until its last ``dec_par`` or ``dec_chk`` transfer, and a job's first ``dec_cmd`` is sent only
  after ``enc_borrow`` was seen low with ``dec_busy`` high.
- REQ-GET-049: a SCRUB reads every unit once, sends every stripe as a check with all k + m
  columns, writes a report entry for each failing stripe while fewer than auxlen entries were
  written, and completes with the count, the overflow flag and the mask of shards whose CRC32C
  differs from the record.
- REQ-GET-050: the completion status is the first of INVALID, DMA_ERROR, UNRECOVERABLE,
  SINGULAR, DATA_CORRUPT and OK that applies, and the completion fields are those of the record.
- REQ-GET-051: a GET that decodes completes only after its ``gend`` (none for a singular GET) and
  after phase B has checked its rebuilt shards.
- REQ-GET-052: every read command of the control part is tagged, carries eop and covers whole
  64-byte beats, and phase A and phase B each emit one 32-byte word per cycle when their streams
  are ready.
- REQ-GET-053: a MIGRATE sends ``madm`` only after its verify pass found at most m erasures and
  no DMA error, and a refused ``mres`` completes with its status, no ``mobj`` and no ``mgo``.
- REQ-GET-054: after an OK ``mres`` the control part of a MIGRATE sends exactly clen bytes of the
  object toward en_hfd, one ``mgo`` whose ``ok`` is clear after a rebuilt CRC mismatch, a singular matrix or a
  DMA error, and completes with ``rel`` only after ``mdone``: OK when ``mdone_ok`` is set,
  otherwise DMA_ERROR, SINGULAR or DATA_CORRUPT. An OK completion carries the clen of
  ``mdone``.
- REQ-GET-055: ``mig_busy`` and ``dec_busy`` are high from the intake of a MIGRATE until its
  completion is taken.
- REQ-GET-056: a GET whose named erasures include a data shard, started by the verify pass while
  the decode side is empty, sends stripe 0 on its named erasures before its verify pass ends, and
  phase B takes no job whose verify pass has not ended.
- REQ-GET-057: when the verify pass of such a GET finds a failed shard, phase A sends stripe 0
  again on the final erasure set and the rows of the early stripe are dropped. When the job
  completes DMA_ERROR or UNRECOVERABLE instead, the early stripe's rows are dropped, the job
  completes only after its early stripe has been sent, and ``dec_busy`` stays high until the last
  dropped row.
- REQ-GET-058: a GET that uses en_rs sends its ``gjob`` only after the ``dec_solve`` result of
  its first stripe on the final erasure set, and after a singular result of that stripe it sends
  no ``gjob`` and no ``gstr`` word and completes SINGULAR. The result of an early stripe that is
  sent again or dropped changes neither.
- REQ-GET-059: the record check compares the record's k, m and l (bytes 2, 3 and 33) with the
  configured values of its profile, and a difference in any of them completes INVALID with no
  other memory access.
- REQ-GET-060: a GET or MIGRATE whose E holds a data shard and no more than m shards requests the
  plan of E with the record's k, m and l and the supports of its profile. When the plan has
  ``res_unrecoverable`` set, a GET completes UNRECOVERABLE with no ``gjob``, no list read, no
  decode read and no ``dec_cmd``, and a MIGRATE completes UNRECOVERABLE with no ``madm``.
- REQ-GET-061: for a GET or MIGRATE with a data shard in E, ``surv`` of every ``dec_cmd`` is the
  survivor set of the plan and phase A reads and sends the columns of those shards only, so a
  single lost data shard of an LRC(12,2,2) stripe sends 6 columns.
- REQ-GET-062: the early pass takes the plan of E0 and starts phase A only when E0 holds a data
  shard and no more than m shards and its plan is not unrecoverable. A verify result waits at most
  43 cycles for the early pass of its job.
- REQ-GET-063: the ``gcpl`` result of a GET holds E in bits 19:0 and the survivor set of its plan
  in bits 51:32, with bits 51:32 zero when E holds no data shard and for INVALID and
  UNRECOVERABLE.
- REQ-GET-064: for every request with 1 <= plan_k <= 16, plan_l <= plan_m <= 4, supports below
  plan_k and E below plan_k + plan_m, en_get_plan gives the rows and survivor set of steps 1 to 3
  of the repair plan, or ``res_unrecoverable`` with zero rows and survivors when step 2 finds too
  few rows. The supports of rows at or above plan_m do not change the result.
- REQ-GET-065: en_get_plan takes a request only while it holds no plan, gives the result at most
  40 cycles after the request handshake, and holds the result unchanged until ``res_ready``.

Verification
~~~~~~~~~~~~

The testbench ``dv/unit/en_get/en_get_ctl_tb.sv`` runs en_get_ctl against a memory image with
random latency and credit return, an en_rs model that checks every ``dec_cmd`` and ``dec_dat``
word and replies with the rows and check results that the generator computed, and an output model
that checks ``gjob`` and ``gstr`` and answers with ``gend``. The generator
``en_get_ctl_gen.py`` builds the objects, shards, parity and CRCs with the reference model and the
crc32c package. It mixes clean and degraded GETs (erasures named and by corrupt CRC, on data and
parity shards), unrecoverable GETs, every record check, record and shard read errors, a corrupt
rebuilt row, ``gend`` with DATA_CORRUPT and DMA_ERROR, SCRUBs with corrupt data and parity and
small report buffers, and MIGRATEs that are refused (UNCHANGED, TOO_LARGE, NO_BUFFER), succeed,
meet a corrupt rebuilt row or a failed shard write. An en_tier and en_stripe model checks
``madm``, ``mobj`` and ``mgo`` and answers with ``mres`` and ``mdone``, whose clen is derived
from the streamed length so that the completion shows which clen it carries. The survivor set of
every GET and MIGRATE comes from the plan of the reference model (``dv/model/enmodel/lrc.py``), and
the testbench drives ``prof_cfg_l`` and ``prof_support`` from the generator's profiles. Outside
get_ctl_lrc every profile has l = 0 and non-zero coefficients, so its supports are full and its
survivor sets are those of release 1.0.

The bound checker ``dv/checkers/en_get_ctl_chk.sv`` holds the handshake, credit, bank and ordering
assertions, and these of the repair plan:

- the supports of every plan request equal the current ``prof_support`` rows of the job's profile,
- an early pass starts phase A only after a plan of E0 that is not unrecoverable,
- a verify result waits at most 43 cycles for an early pass,
- no ``dec_cmd`` survivor set is empty or holds an erased data shard,
- a GET completion has result bits 51:32 zero for INVALID, UNRECOVERABLE or no erased data shard,
  and otherwise, for OK, SINGULAR and DATA_CORRUPT, a survivor set outside E.

The checker of en_get_plan is bound in this testbench too.

===================== ====================================================================
Test                  Scenario
===================== ====================================================================
get_ctl_mix           40 mixed requests, units of 4, 8 and 16 KiB, 80% ready
get_ctl_small         60 mixed requests with 4 KiB units and short objects
get_ctl_scrub         24 SCRUBs
get_ctl_rpt_err       24 SCRUBs, every other one with its report writes completing with err,
                      so a SCRUB that wrote a report completes DMA_ERROR
get_ctl_invalid       14 requests, each of the seven record and request faults twice
get_ctl_empty_crc     16 GETs whose last data shard holds no bytes while the record gives it a
                      CRC other than zero, so the verify pass fails the shard and its rebuilt
                      CRC differs from the record (DATA_CORRUPT)
get_ctl_slow          mixed requests, 40% ready, latency 150 cycles
get_ctl_perf          six back-to-back GETs of 524,416 compressed bytes, RS(8,3), 16 KiB
                      unit, data shards 2 and 5 erased, no stalls, latency 120 cycles
get_ctl_early         24 GETs one at a time, each with a named data shard: kept early stripes,
                      failed shards found by the verify pass (restart), unrecoverable jobs
                      and verify read errors (early stripe dropped), 80% ready
get_ctl_early_slow    as get_ctl_early with 50% ready and 150 cycles of latency
get_ctl_early_tiny    32 GETs one at a time as in get_ctl_early with objects of at most 64k + 1
                      bytes, 100% ready and no added latency, so verify passes end while the
                      early stripe waits for its bank
get_ctl_early_fast    24 such GETs of RS(2,2) with no read latency or jitter, so the verify
                      result arrives as the early pass of its own job ends
get_ctl_early_wait    24 such GETs of RS(1,3) with every shard but one named, so the verify
                      pass reads one unit and its result waits for the early pass
get_ctl_early_skip    24 GETs one at a time as in get_ctl_early, about half of them with
                      m + 1 named erasures, so no early stripe is sent and they complete
                      UNRECOVERABLE
get_ctl_singular      32 GETs as in get_ctl_early, where the en_rs model reports the early
                      stripe, the stripes on the final erasure set, or both, as singular
get_ctl_singular_late as get_ctl_singular with the setup result 40 cycles after the command,
                      60% ready and 100 cycles of latency
get_ctl_lrc           48 requests one at a time, mostly of LRC(12,2,2) with some of
                      LRC(8,2,2), LRC(6,1,2) and Reed-Solomon profiles (see below)
===================== ====================================================================

In get_ctl_early and get_ctl_early_slow the testbench takes the first ``dec_cmd`` after an early
start as the job's stripe 0 on its named erasures. For a job whose final erasure set differs or
that does not decode, the generator gives that stripe's command and columns, and the en_rs model
answers it with rows of a fixed pattern, which fail the ``gstr`` check unless they are dropped.
The test fails with fewer than 8 early starts, with no restart whose early stripe was sent before
the verify result, or with no dropped stripe of a job that did not decode.

In get_ctl_singular and get_ctl_singular_late the en_rs model answers every command with its
setup result and takes the singular flag from the generator, which chooses it for the early stripe
and for the stripes on the final erasure set. A job whose final stripes are singular is expected
to complete SINGULAR with no ``gjob`` and no ``gstr`` word, and any other job completes as it would
without the flag. The test fails with fewer than 2 singular early stripes that were sent again or
dropped, with no singular early stripe that was kept, or with no singular restart after an early
stripe that was not singular.

get_ctl_perf fails when ``gstr`` carries fewer than 0.85 words per cycle from its first to its
last word, or when the first ``dec_cmd`` of a job does not arrive while the previous job's object
is still streaming. It measures 0.905 words per cycle (29.0 compressed bytes per cycle) with every
next job's first stripe overlapping, as does the state before the repair plan was integrated.

get_ctl_early_fast no longer makes a verify result wait, because the early pass takes 14 cycles
with the plan instead of 23 with the survivor build of release 1.0, while the verify pass of its
jobs ends 14 to 19 cycles after the early pass starts. get_ctl_early_wait takes that case over and
fails when no verify result waited for an early pass. It counts 73 such cycles.

get_ctl_lrc runs 16 kinds of request three times each: one named data shard (a local row, 6
survivors of LRC(12,2,2)), two in different groups (both local rows), two in one group (both global
rows), E = {0, 1, 6}, a named shard with a failed shard found by the verify pass (restart), a named
pattern whose plan is unrecoverable (no early start, no decode), a named shard with three failed
shards that make the final plan unrecoverable (early stripe dropped), a clean GET, a singular
four-erasure pattern such as {0, 1, 6, 7} (kept early stripe, SINGULAR), a record whose l differs
from its profile or has bits 7:3 set (INVALID), parity shards only (empty survivor set), a MIGRATE
of one named data shard, a MIGRATE whose plan is unrecoverable (no ``madm``), a SCRUB, a verify
read error after an early start, and a Reed-Solomon GET. The en_rs model reports SINGULAR where the
reference model's rank test finds the chosen rows singular. The test fails with fewer than 8 early
starts, no restart, no dropped early stripe, fewer than 8 stripes with fewer than k survivors, or no
INVALID or UNRECOVERABLE completion. It gives 24 early starts, 12 such stripes, 3 INVALID, 9
UNRECOVERABLE and 3 SINGULAR completions.

``en_get_plan`` has a testbench of its own, ``dv/unit/en_get/plan/tb_en_get_plan.sv``, which
drives every line of ``plan.txt`` from ``python3 dv/model/plan_case.py --out DIR`` (its file format
is given in the script) and compares ``res_unrecoverable``, ``res_rows`` and ``res_survivors`` of
each line with the model. A result that is first valid more than 40 cycles after its request
handshake fails the test. The testbench resets the unit once, with a request in flight at a random
line of the middle half of the file, and sends that request again, so every line is still
compared exactly once. The cases are all 2,516 patterns of one to four erasures of LRC(12,2,2),
every pattern of up to four erasures of Cauchy RS(8,4) and RS(12,4) with l = 0, the rows of
LRC(12,2,2) with l = 0 and l = 1 (global rows whose support misses the shards left over, DR LR-1),
the profile rewritten from RS(16,4) (LR-2) and 400 random profiles, 12,595 lines in all.

The bound checker ``dv/checkers/en_get_plan_chk.sv`` holds the rules of both handshakes, one plan
at a time, the 40-cycle bound and these properties of every result:

- as many rows as erased data shards unless it is unrecoverable, and an unrecoverable result only
  with an erased data shard and with zero rows and survivors,
- every chosen row below m, its parity shard outside E and its support holding an erased data
  shard,
- a survivor set that holds every chosen parity shard and no shard of E, and equals the chosen
  parity shards together with the data shards outside E in the support of a chosen row,
- an unrecoverable result exactly when the rows outside E and outside step 1 that hold a leftover
  shard are fewer than the leftover shards,
- chosen local rows whose support holds exactly one erased data shard that are the rows of step 1,
  no two of them for the same shard,
- every other chosen row holding a leftover shard, with no row that holds one and is not chosen
  ahead of a chosen row in the order of step 2,
- with l = 0, every row over all k data shards and E within m, the k lowest-index shards outside E
  as the survivor set,
- a whole result equal to the plan that the checker works out from the request by steps 1 to 3.

The proof ``formal/en_get_plan`` holds the same properties as immediate assertions and proves them
for every request with k up to 8, with ``res_ready`` free and one reset (the verification document,
"Proofs"). It is complete, because its invariants close k-induction at depth 1, and takes about 15 s
of one core.

Under Verilator, built as the coverage run builds its testbenches, get_plan and get_plan_stall
reach 11 of the 12 lines of en_get_plan and all 28 of its branches (``scripts/coverage.py --all
get_plan get_plan_stall``). The line never reached is the default branch of the state register.
The two tests are not yet in ``dv/coverage.txt``, which is written from a complete coverage run,
and neither are get_ctl_lrc and get_ctl_early_wait. en_get_ctl instantiates the unit, so the
en_get_ctl tests of that list reach it in ``make coverage``. Run alone in the same way, the 17
en_get_ctl tests reach 152 of the 159 lines and 422 of the 424 branches of en_get_ctl, its sub-units
and en_get_plan (``scripts/coverage.py --all`` with their names). The two branches never taken are
the wait of the verify result stage for room in the decode queues and the wait of en_get_plan for
``res_ready``. Neither can be taken there, because each queue holds two entries for the two slots
and the stage takes every plan result in the cycle it arrives. The seven lines never reached are
the default branches of state registers.

===================== ====================================================================
Test                  Scenario
===================== ====================================================================
get_plan              every case of ``plan.txt`` back to back, ``res_ready`` always high
get_plan_stall        the same cases with a request raised in 60% of the cycles in which
                      none waits, and ``res_ready`` high in 50% of cycles
===================== ====================================================================

Archive decoder
---------------

``en_get_arc`` takes the single stream that phase B emits, the object of a GET or of a MIGRATE,
and passes it through en_hfd one object at a time in stream order. Each object enters with
``decode`` and a ``user`` field of the MIGRATE flag and the job:

=========================== ======== ===========================================================
Object                      decode   Result
=========================== ======== ===========================================================
GET                         1        archive blocks decoded for the block parser
MIGRATE to an LZ4 tier      1        archive blocks decoded, stored again as LZ4 or raw blocks
MIGRATE to an archive tier  0        every block passed as stored, for en_hfc to code
=========================== ======== ===========================================================

The format of the new tier is ``mres_fmt``, kept per job from the ``mres`` of the MIGRATE, which
always comes before its stream. The output of en_hfd is split by the MIGRATE flag of ``user``.
en_hfd ends a word at every block boundary, while the realigner of the block parser needs full
words inside an object, so the words of a GET pass an ``en_pack`` before they reach the output
part on ``gstr``. Whether any block of the object was bad is kept beside the packer in a queue of
two entries and given as ``bad`` with the object's last word. A MIGRATE object leaves only after
the GET before it has left the packer, so objects keep their order. The words of a MIGRATE leave
on ``mobj`` as en_hfd gives them, with the job of ``user`` and a clen counted from the bytes that
en_hfd emitted, valid on the last word.

A block marked bad by en_hfd fails its object. For a GET the parser marks the job DATA_CORRUPT,
as for a block CRC mismatch. For a MIGRATE ``mgo`` is held until the last word of the object has
left en_hfd, and its ``ok`` is cleared when any block of the object was bad, so en_stripe writes
no record, ``mdone`` reports ok = 0 and the job completes DATA_CORRUPT with its new buffers
returned and the old placement untouched. The end of each MIGRATE object is queued in a queue of
two entries, one for each job slot, and ``mgo`` is released against its head.

- REQ-GET-111: every object of phase B passes en_hfd once, in order, with decode set for a GET and
  for a MIGRATE whose ``mres_fmt`` was 0, and clear for a MIGRATE whose ``mres_fmt`` was 1.
- REQ-GET-112: the words of a GET leave on ``gstr`` and those of a MIGRATE on ``mobj``, with the
  job of the object, and the last ``mobj`` word carries as clen the bytes of the object that left
  en_hfd.
- REQ-GET-113: ``mgo`` of a MIGRATE is sent only after the last word of its object has left
  en_hfd, and its ``ok`` is clear when en_hfd marked a block of the object bad.
- REQ-GET-114: a GET with a block that en_hfd marked bad completes DATA_CORRUPT, and a MIGRATE
  with such a block completes DATA_CORRUPT unless it has a DMA error or a singular matrix.

The testbench ``dv/unit/en_get/arc/tb_en_get_arc.sv`` runs en_get_arc with en_hfd. It drives
GET and MIGRATE objects in turn as phase B does, with the ``mres`` of each MIGRATE before its
stream and at most two MIGRATEs without a taken ``mgo``, and gives the go of the control part at a
random time after each MIGRATE object has been emitted. It checks every output word against the
expected bytes, the stream and job of every object, the clen of ``mobj``, ``bad`` of every GET,
and that ``mgo`` follows its object's last word with the expected ``ok``. The bound checker
``dv/checkers/en_get_arc_chk.sv`` holds the handshake and queue assertions.

=================== ===========================================================================
Test                Scenario
=================== ===========================================================================
get_arc_mix         60 objects of raw blocks, a third with an archive block whose form byte
                    has reserved bits, which en_hfd passes and marks bad when it decodes
get_arc_slow        40 such objects at 40% valid and 25% ready
get_arc_fast        40 such objects at 100% valid and ready
get_arc_model       24 objects of 100 bytes to 128 KiB framed and coded by the reference model,
                    a quarter with a damaged archive block, expected output from its decoder
get_arc_model_slow  16 such objects at 50% valid and 40% ready
=================== ===========================================================================

Output part
-----------

The output part takes a ``gjob`` for every GET that decodes and then that job's compressed object
on ``gstr``. It parses the block headers, hands compressed blocks to the two decompressors and
raw blocks to a bypass queue, takes the decoded blocks back in block order, checks each one, and
writes the object through the destination list. It reports the end of each job on ``gend`` once
every destination write of the job is done.

================= ==============================================================================
Module            Contents
================= ==============================================================================
en_get_out        job queues for the three sides, order queue, raw queue, status queue
en_get_out_parse  word cursor, header collection and checks, engine choice, payload realigner
en_get_out_buf    payload buffer of one decompressor, 32 KiB in en_ram_sp
en_get_out_order  order restore, byte count, block CRC at 32 bytes per cycle, job status
en_get_out_wr     command cutter, packer, data cursor and realigner, write tracking, ``gend``
================= ==============================================================================

Parsing and dispatch
~~~~~~~~~~~~~~~~~~~~

The parser keeps a cursor into the current ``gstr`` word. The object ends at its last word and
not at the stored clen, because en_hfd makes a decoded object longer than it was stored. A header is collected from one or two words. Block i of a job of n blocks has
ulen 65536, except the last, whose ulen is len modulo 65536, or 65536 when that is zero. The header
is checked in two register stages, and the block is corrupt when any of the following holds:

- bits 30:17 of the header are not zero, which includes the archive bit of a block that en_hfd
  rejected before decoding it,
- a raw block's stored length differs from ulen,
- a compressed block's stored length is 0 or not below ulen,
- the object ends before the header is complete.

After a corrupt header no further block is dispatched. The rest of the object is dropped up to
``gstr`` last, and the job is marked DATA_CORRUPT. The end of the object is only seen when it
arrives, so three faults are found behind the header:

- When the object ends inside a payload, the payload is completed with zero words up to its
  stored length, so a decompressor always receives the whole payload it was promised, and the
  job is marked DATA_CORRUPT.
- When the last block's payload ends before the object does, the rest is dropped and the job is
  marked DATA_CORRUPT.
- When an earlier block's payload ends the object, the missing header marks the job
  DATA_CORRUPT.

A word with ``bad`` set also marks the job DATA_CORRUPT. The block it ends is still dispatched and
written, because en_hfd gives it the length of its header.

A compressed block goes to the first idle decompressor. ``lblk`` is raised from a registered ready
and held until taken, and the block's order entry is written at the same handshake. The payload
then passes through an ``en_realign`` of 32-byte beats, which moves its first byte to lane 0, and
enters the payload buffer of the chosen engine, from which it leaves on ``ldin`` as 32-byte words
with a shorter last word. A raw block's
payload takes the same realigner into the raw queue, and its order entry is written after the
header check. A small route queue names the destination of each payload in the realigner.

Order and block checks
~~~~~~~~~~~~~~~~~~~~~~

The order queue holds one entry per block (source, ulen, header CRC) and one end entry per job. Only
the source named by its head is drained, so ``ldout_ready`` is high for at most one engine, the one
whose block is the oldest in flight, and the other engine's output waits in its own history. Each
word taken is counted against ulen and fed to an ``en_crc32c_32p``. One cycle after a block's last
word, its CRC, its byte count and the engine's error code are compared. A mismatch of any of them,
or an error code other than OK, marks the job DATA_CORRUPT. The end entry closes the job's bytes in
the packer and pushes the job's status into the status queue.

Destination list and writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The list is walked by port 1 of the en_dma list walker (``list_cmd``: sgl, sglcnt, job), which
returns its entries as segments (``list_seg``: addr, len, last, err) in list order at up to one per
cycle. Every segment is taken, including those after len is covered. A failed list read ends the
list with one segment carrying err and last and no bytes, so the job ends short, and the read
error marks the job in ``job_err``.

The cutter takes entries in list order, limits each to the bytes the job still needs, and cuts it
into write commands:

================================ ===============================================
Address of the next byte         Command length
================================ ===============================================
64-byte aligned                  min(bytes left in the entry, 4096)
not 64-byte aligned              min(bytes left in the entry, 32 - address mod 32)
================================ ===============================================

A command of up to 32 bytes therefore stays inside one 64-byte line, and a longer one starts on a
line. After the job's last entry, an end marker carries the short-list flag, which is set when
the list held fewer than len bytes. A command is issued only when the size queue and the tracking
queue have room, and its length enters the size queue when en_dma takes it.

The data side packs the object bytes into full 32-byte words with ``en_pack`` and cuts them into
commands with a word cursor and a second ``en_realign``, so every command's data starts in lane 0.
A word that holds the end of one command and the start of the next is presented twice. When the
object has fewer bytes than the commands (after a decompressor error), the missing bytes are
written as zero so that no command waits for data. Bytes past the last command are dropped up to
the job's end.

Job end
~~~~~~~

The tracking queue holds every issued command and the end marker of each job in issue order. A
command leaves it with its ``wr_done``, and the end marker raises ``gend`` once the job's status
is in the status queue. The status is the first that applies of:

============== ================================================================================
Status         Cause
============== ================================================================================
DMA_ERROR      the list held fewer than len bytes, a write of the job completed with err, or
               ``job_err`` of the job is set
DATA_CORRUPT   a header fault, a decompressor error code, a byte count other than ulen, or a
               block CRC mismatch
OK             otherwise
============== ================================================================================

Queues
~~~~~~

========== ===== ========= ======================================================================
Queue      Depth Width     Contents
========== ===== ========= ======================================================================
job (x3)   2     84/36/32  ``gjob`` fields for the list command, the writer and the parser
route      4     2         destination of each payload in the parser's realigner
order      8     53        source, ulen, CRC, end and fault flag of each block and job end
raw        8     263       raw payload words waiting for their turn
status     4     1         corrupt flag of each finished job
command    4     83        write command or end marker with the short-list flag
size       4     13        length of each issued command, zero for a job's end
tracking   32    6         issued commands and end markers
done       32    1         ``wr_done`` errors waiting for their command to reach the head
========== ===== ========= ======================================================================

All queues are flop ``en_fifo`` instances. The list entries wait in the walker, which holds 64
beats of entries for port 1 and keeps the cutter supplied at any entry size (REQ-DMA-033).

Payload buffers
~~~~~~~~~~~~~~~

The parser reaches the next header only after the current payload has been handed over, and a
decompressor takes its payload only as fast as it decodes. Each engine therefore has a payload
buffer of 512 rows of 64 bytes (2 x 2 fakeram7_256x256), so the parser can hand over a whole
compressed block of up to 32 KiB at 32 bytes per cycle and go on to the next block while the
engine decodes. An engine is idle when it is given a block, so its buffer is empty then and holds
one block at a time. Two words are joined into a row before they are written. Reads run ahead into
two output rows and take the single port before a waiting write, so the buffer takes and delivers
a word per cycle. The length of the block sets the word count and the byte count of the last
word.

With two stand-in decompressors of 16 output bytes per cycle and a 512-byte input ring each, the
unit testbench measures 28.2 output bytes per cycle on 2.4:1 data with the payload buffers. Without
them it measured 16.2, because only one engine decodes at a time.

Requirements
~~~~~~~~~~~~

- REQ-GET-100: every ``gjob`` produces one list command of sglcnt entries at sgl with the job on
  port 1 of the en_dma list walker, and every segment of the list is taken.
- REQ-GET-101: every block header of the object is parsed. The ulen of a block is 65536, except
  that of the last block, which is len modulo 65536, or 65536 when that is zero.
- REQ-GET-102: a compressed block is sent to one decompressor as one ``lblk`` with its stored
  length and ulen, followed by its payload as 32-byte ``ldin`` words with a shorter last word that
  carries last. A raw block bypasses the decompressors.
- REQ-GET-103: output is taken only from the engine or raw path whose block is the oldest in
  flight, and ``ldout_ready`` is never high for another engine.
- REQ-GET-104: a block whose CRC32C differs from its header, whose byte count differs from ulen,
  or that ends with a decompressor error code makes the job DATA_CORRUPT.
- REQ-GET-105: a header with bits 30:17 set, a raw block whose stored length is not ulen, a
  compressed block whose stored length is 0 or not below ulen, or a header cut by the end of the
  object makes the job DATA_CORRUPT, and no block after it is dispatched. A payload cut by the end
  of the object, a last payload that ends before the object, and an earlier payload that ends it
  make the job DATA_CORRUPT, and the cut payload is dispatched completed with zero bytes.
- REQ-GET-106: a job writes the first min(len, list bytes) bytes of the object through the list in
  list order, at any byte alignment, and nothing outside the list or past len. A command longer
  than 32 bytes starts 64-byte aligned and holds at most 4096 bytes, a shorter one stays inside one
  64-byte line, and its data words start in lane 0.
- REQ-GET-107: a job whose list holds fewer than len bytes, whose list read or writes fail, or
  whose ``job_err`` is set ends DMA_ERROR, which takes precedence over DATA_CORRUPT.
- REQ-GET-108: ``gend`` is sent in job order, and only after every write command of the job has
  its ``wr_done``.
- REQ-GET-109: under every fault above, every stream of the job is consumed to its end: ``gstr``
  up to last, every dispatched block up to its last ``ldout`` word, and the list up to its last
  segment, and
  every write command receives all of its data.
- REQ-GET-110: with two decompressors of 16 output bytes per cycle, the output part writes at
  least 24 bytes per cycle on 2:1 data.
- REQ-GET-115: a ``gstr`` word with ``bad`` set makes its job DATA_CORRUPT, or DMA_ERROR under
  REQ-GET-107, and changes no dispatch.

Verification
~~~~~~~~~~~~

The testbench ``dv/unit/en_get/out/tb_en_get_out.sv`` drives en_get_out with objects that the
generator ``get_out_gen.py`` compresses with the lz4 library and frames with the reference model.
Two stand-in decompressors in the testbench take the blocks in dispatch order, compare every
payload word, and return the output and error code that the reference model's block decoder gives,
at a random rate and never before the payload has ended. Their input buffer is a knob. The walker
port and the write client follow the en_dma protocol with a latency and random ready. The testbench
checks the block descriptors, the engine that drains, every write command's shape, the status
and order of every ``gend`` and that all of the job's writes were done before it, and at the end
every destination byte of the jobs that wrote good data and that no byte outside the lists was
written. The expected status comes from the reference model's object decoder and the list length.
The bound checker ``dv/checkers/en_get_out_chk.sv`` holds the handshake, one-engine, command
shape, status code and queue room assertions.

===================== =======================================================================
Test                  Scenario
===================== =======================================================================
get_out_clean         14 objects of 1 byte to 300,000 bytes, compressible, random and mixed
get_out_small         40 objects of 1 to 3,000 bytes, 50 to 60% ready
get_out_faults        30 objects with header, CRC, payload, length, archive bit, extra block,
                      ``bad`` word, short list and list read faults
get_out_stall         as get_out_faults with 25 to 35% ready and 150 cycles of latency
get_out_rate          four 1 MiB objects of 2:1 data, 16 output bytes per cycle per engine,
                      512-byte input ring, fails below 24 bytes per cycle
get_out_tails         8 objects with a few bytes past the last block or ending inside its header
get_out_write_err     12 objects, every third one with its destination writes completing with
                      err, so that job ends DMA_ERROR with its data written
get_out_slow_out      as get_out_small with the write client 5% ready and every other port 100%,
                      so a checked header waits for room in the order queue
get_out_faults_bursty as get_out_faults with another seed and ``gstr`` 25% valid, the rate of
                      en_hfd on 2:1 blocks
get_out_rate_8b       as get_out_rate with ``gstr`` at 8 bytes per cycle, so the order queue and
                      the payload buffers run with blocks arriving at the rate of en_hfd
===================== =======================================================================
