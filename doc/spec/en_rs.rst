en_rs
=====

en_rs computes the parity of Cauchy Reed-Solomon stripes. It holds the coefficient matrices of the
eight profiles, multiplies each incoming data word by the four coefficients of its column in
GF(2^8) with the polynomial 0x11D, and sums the products of all columns of a stripe in one of two
parity banks. When a stripe's last word has been added, the bank is drained row by row to
en_stripe while the next stripe fills the other bank. The unit now serves the encoder role only.
The rebuild and check roles of the later decoder will use the same datapath and banks.

Register layouts are in the interface document. Requirements are numbered ``REQ-RS-nnn``.

Ports
-----

``creg`` is a request and response pulse pair. The other streams follow the handshake rules of the
architecture document.

============== ===== ===========================================================================
Port           Dir   Fields
============== ===== ===========================================================================
creg           in    valid, write, addr[15:0], wdata[31:0]; response done, rdata[31:0], err
prof_busy      in    [7:0], one bit per profile, set while a job in flight uses it
prof_cfg       out   prof_cfg_k[39:0], prof_cfg_m[23:0], prof_cfg_valid[7:0]
dec_busy       in    the decoder role has a job in progress (tied low until it exists)
enc_borrow     out   the encoder role holds bank 1
enc_dat        in    valid/ready, data[255:0], col[3:0], word[8:0], profile[2:0], m[2:0], last,
                     words[9:0]
enc_par        out   valid/ready, data[255:0], row[1:0], last
============== ===== ===========================================================================

``prof_cfg_k`` holds five bits and ``prof_cfg_m`` three bits per profile, profile 0 in the low
bits. The parameters LANES (32) and WORD_W (9) set the bytes per word and the width of the word
index. Only the formal proof uses other values.

Column stream
-------------

en_stripe sends every stripe as its data units in column order, each unit from word 0 upwards.
``col`` is the data shard and ``word`` the 32-byte word in the unit. ``profile`` and ``m`` select
the coefficients and the number of parity rows and are the same for every word of a stripe.
``last`` marks the final word of the stripe, and with it ``words`` gives the length of the parity
rows, which is the length of unit 0. Every unit holds an even number of words, because units are
padded to 64 bytes, and unit 0 is the longest unit of the stripe. A stripe with m = 0 is accepted
and produces no parity. An m above 4 is illegal and is flagged by the bound checker. The unit
treats such a stripe as m = 4, so the drain still ends after row 3 and frees the bank.

Parity leaves on ``enc_par`` as m rows of ``words`` words, row 0 first. ``last`` marks the final
word of every row. Stripes leave in the order they arrived.

Datapath
--------

A word passes three register stages before it reaches a bank.

===== =======================================================================================
Stage Work
===== =======================================================================================
s1    the accepted word, its fields and the bank it fills
s2    the four coefficients c(r, col) of its profile, read from the coefficient registers
s3    the four products of 32 lanes (128 en_gf_mul instances)
===== =======================================================================================

Each parity row of a bank is a pair of 256 x 256 single-port RAMs (en_ram_sp), one for even and
one for odd words, so a RAM address holds a 64-byte row. A bank is two such pairs for each of the
four parity rows, and the two banks use 16 macros. An even word in s3 reads its row pair, and the
following odd word writes both words back. The write data is the product for column 0 and the
product added to the read data for later columns. Reads and writes of a stripe therefore alternate
on the RAMs at one word per cycle. A row pair is written back before the next pair is read, and
the next column starts at word 0 only after the last pair of the previous column was written, so
no read can see stale data.

Banks
-----

Each bank is free, filling, full or draining. The first word of a stripe takes a free bank, bank 0
first. When the stripe's last pair has been written, the bank is full. The drain takes the full
bank, reads one row pair every cycle that the four-entry pair buffer has room, and frees the bank
with the read of the last pair of row m - 1. The pair buffer sends the even and then the odd word
of every pair. A stripe therefore fills one bank while the previous stripe drains from the other.
``enc_dat_ready`` is low only at the first word of a stripe that finds no bank it may take.

The encoder role owns bank 0. It may borrow bank 1 only while ``dec_busy`` is low, and
``enc_borrow`` is high while it holds bank 1. The decoder role must start a job only while
``enc_borrow`` is low and must keep ``dec_busy`` high for the whole job. Raising ``dec_busy``
never takes bank 1 away from a stripe that already holds it.

Registers
---------

The profile page of profile c is at 0x4000 + 0x100 * c. The unit decodes CFG at offset 0x00 and
the sixteen COEF words at 0x40 to 0x7F. Address bits 1:0 are ignored. The response follows the
request by one cycle.

====== ====== ==============================================================================
Offset Name   Stored
====== ====== ==============================================================================
0x00   CFG    bits 4:0 k and bits 10:8 m; other bits read as zero
0x40   COEF   four coefficients per word, c(r, j) in byte j % 4 of the word at
              0x40 + 16 * r + 4 * (j / 4)
====== ====== ==============================================================================

A profile is valid when 1 <= k <= 16 and m <= 4. All registers reset to zero.

Requirements
------------

- REQ-RS-001: every word of parity row r of a stripe is the sum over the stripe's columns j of
  c(r, j) times the column's word in GF(2^8) with the polynomial 0x11D, where a column shorter than
  the row counts as zero beyond its end.
- REQ-RS-002: the parity of a stripe is sent as m rows of ``words`` words in row and word order,
  with ``last`` on the final word of each row, and stripes are sent in arrival order.
- REQ-RS-004: ``enc_dat_ready`` is low only at the first word of a stripe while no bank can be
  taken.
- REQ-RS-005: a stripe with m = 0 produces no ``enc_par`` word and frees its bank.
- REQ-RS-006: the products of column 0 replace the bank contents and later columns add to them, so
  a bank needs no clearing between stripes.
- REQ-RS-010: CFG reads return k in bits 4:0 and m in bits 10:8, COEF reads return the word last
  written, and every register reads zero after reset.
- REQ-RS-011: ``creg_done`` is high exactly one cycle after each ``creg_valid``.
- REQ-RS-012: a write to a profile whose ``prof_busy`` bit is set responds with err and changes no
  register.
- REQ-RS-013: an access to any other offset of a profile page responds with err, and a read of it
  returns zero.
- REQ-RS-014: ``prof_cfg_valid`` of a profile is high exactly when 1 <= k <= 16 and m <= 4.
- REQ-RS-020: a bank is never written while it still owes parity reads of an earlier stripe.
- REQ-RS-021: while ``dec_busy`` is high no stripe starts in bank 1.
- REQ-RS-022: a stripe fills one bank while the previous stripe drains from the other.

Verification
------------

The testbench dv/unit/en_rs/en_rs_tb.sv loads eight profiles with random Cauchy matrices, k from
1 to 16 and m from 1 to 4, and checks register read-back, refused writes to busy profiles and
unmapped offsets. It then streams stripes of all three unit sizes, full and short, with random
gaps on both streams, and compares every parity word with values computed by the galois package.
The first quarter of the stream runs with ``dec_busy`` high. The bound checker
dv/checkers/en_rs_chk.sv holds the handshake, bank and pair buffer assertions and checks that m
is at most 4 on every column word.

The proof in formal/en_rs/ uses LANES = 1 and WORD_W = 2, so units of up to four words, and a
legal column stream as assumption. It shows REQ-RS-020 and the drain bookkeeping with a shadow
count of owed parity reads per bank, and REQ-RS-021. Each file runs one task.

================ ================= ==================================================
File             Engine            Result
================ ================= ==================================================
en_rs.sby        abc pdr           passes, unbounded
en_rs_bmc.sby    smtbmc bitwuzla   passes to depth 24
en_rs_cover.sby  smtbmc bitwuzla   both banks owe parity at once, reached at step 9
================ ================= ==================================================
