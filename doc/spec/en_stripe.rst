en_stripe
=========

en_stripe lays the stored object out over the k data shards of its buffers,
writes the data units through DMA write client 1, feeds them to en_rs, and writes the parity units
that en_rs returns through DMA write client 2. It keeps the CRC32C of every shard, writes the
placement record when the object is complete and then reports the job to en_host on ``scpl``.
Plans and objects reach it through en_hfc, which passes on the plans of en_tier and the objects
of en_merge (PUT, on ``obj``) and en_get (MIGRATE, on ``mobj``), with the blocks of archive
tiers coded. The same path therefore re-stripes the object of a MIGRATE.

Every byte is placed as it arrives. Byte x of the object goes to stripe x / (kU), data shard
(x mod kU) / U and shard offset s * U + (x mod U), so the object's length is needed only at its
end. Layouts of shards and records are in the interface document. Requirements are numbered
``REQ-STRIPE-nnn``.

The unit is built from two modules:

============= ========================================================================
Module        Contents
============= ========================================================================
en_stripe     plan and handle intake, byte packer, placement, padding, CRCs, record,
              completion
en_stripe_wr  address adder, command queue and data queue of one DMA write client, and the
              count of its commands that have no completion yet
============= ========================================================================

Ports
-----

All streams follow the handshake rules of the architecture document.

=========== ===== ==============================================================================
Port        Dir   Fields
=========== ===== ==============================================================================
wplan       in    valid/ready, job[3:0], k[4:0], m[2:0], l[2:0], profile[2:0], unit[1:0],
                  pool[3:0], tier[1:0], policy[5:0], len[31:0], ctime[63:0], rec[63:0], mig,
                  fmt
whdl        in    valid/ready, handle[63:0], last; k + m handles after each plan, data first
obj         in    valid/ready, data[255:0], bytes[5:0], last, job[3:0], clen[31:0]
mobj        in    as ``obj``, the object of a plan with mig = 1
wr1_cmd     out   valid/ready, addr[63:0], len[12:0], job[3:0], tagged (1)
wr1_dat     out   valid/ready, data[255:0], last
wr1_done    in    valid, err (pulse)
wr2_cmd     out   valid/ready, addr[63:0], len[12:0], job[3:0], tagged (1)
wr2_dat     out   valid/ready, data[255:0], last
wr2_done    in    valid, err (pulse)
enc_dat     out   valid/ready, data[255:0], col[3:0], word[8:0], profile[2:0], m[2:0], last,
                  words[9:0]
enc_par     in    valid/ready, data[255:0], row[1:0], last
enc_busy    out   an object with parity is between its plan and its last parity word
scpl        out   valid/ready, job[3:0], tier[1:0], profile[2:0], unit[1:0], pool[3:0], k[4:0],
                  m[2:0], clen[31:0]; PUT only
mgo         in    valid/ready, job[3:0], ok; once per MIGRATE plan
mdone       out   valid/ready, job[3:0], ok, clen[31:0]; once per MIGRATE plan
=========== ===== ==============================================================================

``wr1`` and ``wr2`` connect to write clients 1 and 2 of en_dma. A PUT does not wait for
``wr_done``, because en_host waits for en_dma to report the job idle before it completes it.
Only a MIGRATE uses the completions.

Object sequence
---------------

The unit takes one object at a time. It accepts a plan, then the plan's k + m handles up to the
one marked last, and only then the object stream. When the last word of the object has been
placed, it waits until every parity stripe has been drained from en_rs and every command of the
object has been accepted by en_dma, writes the record, and presents ``scpl`` once the record
command has been accepted. The next plan is accepted after ``scpl`` has been taken. ``clen`` is
sampled with the object's last word and other words may carry any value.

Placement
---------

The object words pass the common byte packer (en_pack), which turns words of 1 to 32 bytes into
full 32-byte words with only the last one partial. Because U is a multiple of 32, every packed
word falls into exactly one unit, and the unit holds a column counter, a word counter and the
stripe offset s * U. Each placed word goes in the same cycle to the data queue of client 1, to the
encoder queue (when m > 0) and to the data CRC.

The last word of the object is zero above its valid bytes. If it is at an even word of its unit,
one more zero word follows, so the unit ends on a multiple of 64 bytes. Units after the last byte
are neither written nor sent to en_rs.

Each placed word goes to en_rs with its column, its word index in the unit, the profile and m.
``last`` marks the final word of each stripe, which is the final word of unit k - 1 or the final
word of the object. With it ``words`` gives the parity length, the full unit unless the object
ends in unit 0 of its last stripe.

Shard writes
------------

Words are grouped into commands of at most 32 words (1 KiB). A command ends at a 1 KiB boundary of
the unit, at the end of the unit or at the end of the object, so every command starts 64-byte
aligned and covers a multiple of 64 bytes. The command is queued after its last word is in the data
queue, so en_dma never waits for its data. Its address is the shard's handle plus the shard
offset, formed in two 32-bit steps.

=========== ============ ========= ===============================================================
Queue       Entries      Width     Contents
=========== ============ ========= ===============================================================
data        64           257       word and last, in en_fifo built on en_ram_1r1w
command     8            78        address, length, record mark
encoder     2            286       the enc_dat fields
=========== ============ ========= ===============================================================

Parity words from en_rs go straight into the data queue of client 2. Parity row r of stripe s is
written at handle k + r plus s * U, with the same command rules, and ``last`` of ``enc_par`` ends
a row. ``enc_par_ready`` is high while client 2 has room, so data and parity each move 32 bytes per
cycle.

CRCs
----

Every shard has its own CRC register, sixteen for data and four for parity. Each placed or parity
word updates the register of its shard through en_crc32c_32p, whose data stage is registered, so
the register is written one cycle after the word. Padding bytes are included. The registers start
at 0xFFFFFFFF with each plan, and the record holds their inverted values. A data shard that
received no word has the CRC 0.

Record and completion
---------------------

The record is built from the plan, the sampled clen, the handles and the CRCs as ten 32-byte
words. Byte 32 holds the plan's ``fmt`` (0 LZ4, 1 archive) and byte 33 the plan's ``l``, which
en_tier takes from the profile's configuration at admission. It is written on client 1 as one
320-byte command at ``rec``, after all data commands of the object. Handle and CRC slots from
k + m to 19 are zero. ``scpl`` carries the plan's fields
and clen.

With m = 0 no word goes to en_rs, no parity is written and the record lists only the data shards.

A locally repairable profile needs nothing else here. Its local rows are coefficient rows with
zeros, so every data unit of a stripe still goes to en_rs, and the parity of every row, local or
global, is written as for any profile.

MIGRATE
-------

A plan with mig = 1 is served in its place in plan order like any other. Its object is taken from
``mobj`` instead of ``obj`` and is placed, encoded, written and checksummed exactly as a PUT's.
The record it writes at ``rec`` holds the plan's new placement with version 1, and the object's
len, clen, ctime and policy.

The record of a MIGRATE names new buffers and must not exist unless they hold the object, so it
waits for two conditions. en_get must have sent ``mgo`` with ok = 1, which it does once the
CRCs of the shards it rebuilt have matched the old record, and every shard and parity command
of the object must have its ``wr_done`` without err. ``mgo`` is taken at any time after the plan,
before or after the object ends. With ok = 0 on ``mgo`` or an err on any completion, no record is
written and ``mdone`` reports ok = 0. Otherwise the record is written, and ``mdone`` follows the
completion of the record command with ok = 1 when it has no err. ``mdone`` carries the clen the
record was written with, which is the length of the object as en_hfc passed it, so that en_get
can report the new stored length. A MIGRATE produces no ``scpl``, and the next plan is accepted
once ``mdone`` has been taken.

Each write client counts its commands that en_dma has accepted and not yet completed.
Completions arrive in command order, so when a MIGRATE plan is accepted the count of older
commands is kept, and that many completions are passed over before errors are counted for the
MIGRATE. A late error of an earlier PUT therefore never fails a MIGRATE.

Requirements
------------

- REQ-STRIPE-001: byte x of the object is written to data shard (x mod kU) / U at the shard's
  handle plus (x / (kU)) * U + (x mod U).
- REQ-STRIPE-002: the unit holding the last byte is zero-padded to a multiple of 64 bytes, and
  units beyond the last byte are not written.
- REQ-STRIPE-003: parity row r of stripe s is written at handle k + r plus s * U with the length of
  data unit 0 of that stripe, and equals the code of the interface document.
- REQ-STRIPE-004: the record holds the plan fields, clen, the k + m handles and the CRC32C of every
  shard over its written length, with all other bytes zero, and is written at ``rec``.
- REQ-STRIPE-005: ``scpl`` is presented only after the record command has been accepted, once per
  object and in plan order, with the plan's job, tier, profile, unit, pool, k, m and the object's
  clen.
- REQ-STRIPE-006: with m = 0 nothing is sent to en_rs and nothing is written on client 2.
- REQ-STRIPE-007: every shard command starts 64-byte aligned, covers a multiple of 64 bytes up to
  1 KiB within one unit, and carries the plan's job and tagged = 1.
- REQ-STRIPE-010: the object stream is accepted only after the plan and all its handles, and the
  next plan only after ``scpl`` has been taken.
- REQ-STRIPE-011: with k = 1 every stripe is one unit, and every parity shard is as long as the
  data shard.
- REQ-STRIPE-012: objects that end exactly on a stripe boundary, one byte past it and 64 * k + 1
  bytes past it are laid out as REQ-STRIPE-001 to 004 require.
- REQ-STRIPE-013: the words of each command follow in command order with ``last`` on the
  command's final word.
- REQ-STRIPE-020: the record command is presented only after every parity command of the object
  has been accepted.
- REQ-STRIPE-021: ``enc_dat`` carries each stripe's units in column order from word 0, with
  ``last`` on the stripe's final word and ``words`` equal to the length of unit 0 in words.
- REQ-STRIPE-022: ``clen`` is taken from the object's last word only.
- REQ-STRIPE-030: the object of a plan with mig = 1 is taken from ``mobj`` only, and the object of
  any other plan from ``obj`` only, in plan order.
- REQ-STRIPE-031: a MIGRATE object's shards, parity, CRCs and record fields follow REQ-STRIPE-001
  to 007 as for a PUT.
- REQ-STRIPE-032: the record of a MIGRATE is commanded only after ``mgo`` with ok = 1 and after
  every command of the object has its ``wr_done``, none with err.
- REQ-STRIPE-033: every MIGRATE plan gets exactly one ``mdone`` and no ``scpl``. ok is 1 exactly
  when ``mgo`` had ok = 1, every shard command and the record command completed without err, and
  the record command has completed.
- REQ-STRIPE-034: a completion with err of a command issued before a MIGRATE plan was accepted
  does not change that MIGRATE's result.
- REQ-STRIPE-035: byte 32 of every record holds the plan's ``fmt`` in bit 0 with bits 7:1 zero.
- REQ-STRIPE-036: an ``mdone`` with ok = 1 carries as clen the clen of the record it reports.
- REQ-STRIPE-037: byte 33 of every record, of a PUT and of a MIGRATE, holds the plan's ``l`` in
  bits 2:0 with bits 7:3 zero.

Verification
------------

The testbench dv/unit/en_stripe/en_stripe_tb.sv connects en_stripe to en_rs, a behavioural
object source, plan and handle sources and two behavioural write clients with random ready. The
script dv/unit/en_stripe/en_stripe_gen.py generates the objects and a model of the layout, the
parity (galois), the CRCs (crc32c) and the record. The testbench compares every written word with
the model, checks that nothing else is written and that no word is written twice, and compares
every completion. The cases include RS(4,2), RS(8,3), RS(16,4), RS(12,4), k = 1 with m = 3, m = 0,
all three unit sizes, objects ending exactly on a stripe boundary, one byte past it and
64 * k + 1 bytes past it, objects ending on a unit boundary inside a stripe and on a 1 KiB command
boundary, and objects of 1, 31 and 33 bytes. The tests run these cases at ready and valid rates of
80, 45 and 100 percent, and a fourth test runs 48 objects of 1 to 299 bytes back to back.

The MIGRATE tests (en_stripe_migrate at 80 percent, en_stripe_migrate_slow at 45 percent) turn
about half of these objects into MIGRATE objects on ``mobj``, interleaved with PUT objects in
plan order. The write clients complete every command after 0 to 40 cycles, in order, with err
on chosen commands. The MIGRATE outcomes cycle through an early go with ok, a go with ok = 0,
an error on one data command, an error on the last parity command, a go held until the writes
drain, and an error on the record command. Half of the PUT record commands fail as well, and
their errors arrive after the next plan. The testbench checks that a MIGRATE record command is
accepted only after its go and with no write outstanding, that no other record is written, and
every ``mdone``, with its clen when ok = 1. Every plan of every test carries a random ``fmt`` and a
random l from 0 to m, so the record comparison covers bytes 32 and 33 of PUT and MIGRATE records.
en_stripe_lrc runs the cases of en_stripe_layout and ten more objects under LRC(12,2,2) (profile 6,
loaded with the coefficients of the test data document), at the three unit sizes, ending exactly on
a stripe boundary, one byte past it and 64 * k + 1 bytes past it, and one of three stripes and
5,000 bytes. en_stripe_stall runs the MIGRATE cases with write client 1 taking no data for 200
to 800 cycles at random times, so that a record finds the data queue of its writer nearly full
and waits for room. The
bound checkers dv/checkers/en_stripe_chk.sv and dv/checkers/en_stripe_wr_chk.sv hold the
handshake, command shape, queue and placement assertions.
