en_rs
=====

en_rs holds the coefficient matrices of the eight profiles and computes Cauchy Reed-Solomon sums
over GF(2^8) with the polynomial 0x11D for three roles. The encoder role computes the parity of PUT
stripes for en_stripe. The rebuild role recovers up to four erased data units of a stripe from the
survivor set that en_get chooses, and the check role sums all k + m units of a SCRUB stripe and
reports the parity rows that are not zero. Sums collect in two parity banks, so one stripe fills a
bank while the previous stripe drains from the other.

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
prof_cfg       out   prof_cfg_k[39:0], prof_cfg_m[23:0], prof_cfg_l[23:0], prof_cfg_valid[7:0]
prof_support   out   [511:0], the support of parity row r of profile c at bits 64c + 16r + 15 :
                     64c + 16r
dec_busy       in    the decoder role has a job in progress
enc_busy       in    the encoder role has an object in progress
enc_borrow     out   the encoder role holds bank 1
enc_dat        in    valid/ready, data[255:0], col[3:0], word[8:0], profile[2:0], m[2:0], last,
                     words[9:0]
enc_par        out   valid/ready, data[255:0], row[1:0], last
dec_cmd        in    valid/ready, check, profile[2:0], erase[15:0], surv[19:0]
dec_dat        in    valid/ready, data[255:0], col[4:0], word[8:0], last, words[9:0]
dec_par        out   valid/ready, data[255:0], row[1:0], last
dec_solve      out   valid, singular
dec_chk        out   valid/ready, bad[3:0]
============== ===== ===========================================================================

``prof_cfg_k`` holds five bits and ``prof_cfg_m`` and ``prof_cfg_l`` three bits per profile, profile
0 in the low bits. Bit j of a row of ``prof_support`` is set when j is below the profile's k and the
coefficient c(r, j) is not zero. It is decoded from the registers with no storage of its own, so it
follows every accepted write from the next cycle on, and it is zero after reset. Each bit is a
compare of k with a constant and an OR of one coefficient byte, because the bus crosses the chip
to en_get. In synthesis of en_rs alone (``make synth TOP=en_rs TOP_F=rtl/en_rs.f SYNTH_KEEP=``)
the latest path from a register to a port ends at ``enc_par_data`` with 187 ps to spare by the
estimate of the layout, so every path to ``prof_support`` has at least that. ``enc_busy`` comes
from en_stripe and is high from the handle intake of an object with parity until its last parity
word is written. The parameters LANES (32) and WORD_W (9) set the bytes per word and the width of
the word index. Only the formal proof uses other values.

Encoder role
------------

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

Decoder roles
-------------

en_get sends one ``dec_cmd`` before the columns of every stripe. The columns follow on ``dec_dat``
in increasing shard order, each exactly ``words`` words long and zero past the end of a short
unit. ``col`` is the shard index (data shards 0 to k - 1, parity shard k + r for row r). ``last``
marks the final word of the final column. ``words`` is read only with ``last``, and it must be
even. Commands are queued ahead of the columns, so a command sent while the previous stripe still
streams costs no cycle at the stripe boundary.

A rebuild (``check`` = 0) names in ``erase`` the e erased data shards (1 to 4, all below k) and in
``surv`` the survivor set of en_get's repair plan. It holds exactly e parity shards, those of the
chosen rows r_1 < ... < r_e, and every data shard outside ``erase`` whose coefficient in one of
these rows is not zero. The set may hold any number of data shards: k - e for a Cauchy profile with
l = 0, five for one lost data shard of an LRC(12,2,2). The setup reads only ``erase`` and the parity
shards of ``surv``, and no column is counted, so a data shard left out of ``surv`` adds nothing to
the sums and needs no other handling. With the erased shards j_1 < ... < j_e the
unit inverts the e-by-e matrix M[t][u] = c(r_t, j_u). Survivor column i then enters with the
coefficient sum_t Minv[u][t] * c(r_t, i) on output row u if it is a data shard, and with
Minv[u][t] if it is parity shard k + r_t. The sums are the erased units. They leave on ``dec_par``
as e rows of ``words`` words, row u holding shard j_u, with ``last`` on the final word of each
row. Words past the end of a short erased unit come out as zero.

Every command ends its setup with one ``dec_solve_valid`` pulse, in command order and before the
next ``dec_cmd`` handshake. ``dec_singular`` is set with it when the e-by-e matrix of a rebuild has
no inverse, which happens only with a profile whose coefficients are not a Cauchy matrix, an LRC
among them. Such a stripe still takes its columns and sends its e rows, but every word is zero, so
the user must discard them and fail the job.

A check (``check`` = 1) has ``erase`` = 0 and sends all k + m shards. Data shard j enters with the
code coefficients c(r, j) and parity shard k + r with 1 on row r and 0 elsewhere, so every row of
a clean stripe sums to zero. No ``dec_par`` word is produced. Instead one ``dec_chk`` entry per
stripe gives in ``bad`` the rows r < m whose sum is not zero. It is taken from the write-back of the
last column, and the bank is free again with the last write.

Solve and inverse cache
-----------------------

The command setup decodes the erasure count and the parity rows of the survivors and looks up the
inverse cache. The cache holds the last four inverses, keyed by profile, ``erase`` and ``surv``. On
a miss, four cycles gather the columns c(r_t, j_u) of the erased shards into a 4-by-4 matrix, padded
with the identity below and right of the e-by-e block, and the Gauss-Jordan unit inverts it.

The inverter holds one 4-by-8 augmented matrix and one pivot step, which it applies to the four
columns in turn. Each column takes three cycles: pivot search with row swap and the inverse of
the pivot from a constant table (``en_rs_ginv.v``, written by ``en_rs_ginv.py``), scaling of the
pivot row, and elimination in the other rows. Scaling and elimination share one array of 32
multipliers. There is no divider. The pivot of column 0 is searched in the cycle before the
start, from column 0 of the gathered matrix, which the setup writes first. The inverse is
therefore ready 12 cycles after the start, and a new matrix may start once the previous result is
out. The setup waits for the result, so only one solve is ever in progress. A singular matrix is
kept out of the cache, so every stripe of the pattern is solved again, and it is reported on
``dec_solve``. The inverse is inserted into the first free entry, or else over the entry inserted
longest ago. A hit does not change the order.

An LRC has structural zeros, so a zero pivot is normal for a profile that software loads
correctly. Of the 2,236 patterns of one to four erasures of the LRC(12,2,2) test profile that
rebuild, 374 have a zero in column 0 of row r_1 and 890 meet a zero pivot in some column without a
row exchange (``make test-selftest``). E = {0, 1, 6} is one of them: local row 1 repairs shard 6,
global rows 2 and 3 solve shards 0 and 1, and row r_1 = 1 of M is [0, 0, 1]. The row exchange of
the pivot search and the singular flag are therefore relied on for every LRC profile.
en_rs_decode_lrc rebuilds all 2,236 of them in the unit, and the 13 singular patterns as well.

Every accepted register write to a profile page clears that profile's cache entries, and a
result whose profile was written during the solve is not inserted. Because a coefficient write
to a profile in use is refused, a stripe never sees its coefficients change.

=============================== ====================================================
Setup case                      Cycles from the ``dec_cmd`` handshake to the context
=============================== ====================================================
check                           2
rebuild, cache hit              2
rebuild, cache miss             19
=============================== ====================================================

Two contexts are held (inverse, parity rows, k, row count, check flag), one for the stripe
streaming and one for the next. A context is read only in stage s1 and is free again once the
stripe's last word has left s1. ``dec_cmd_ready`` is low while both are in use or the setup is busy.

Datapath
--------

The encoder word passes three register stages before it reaches a bank, the decoder word four.

===== ====================================================================================
Stage Work
===== ====================================================================================
s1    the accepted word, its fields and the bank it fills
s2    encoder: c(r, col) of its profile. Decoder: c(r_t, col) and the parity-row match
s3    encoder: the four products of 32 lanes. Decoder: the four row coefficients, a sum of
      four products of the inverse and the code coefficients
s4    decoder: the four products of 32 lanes
===== ====================================================================================

The two roles have their own multiplier arrays (128 en_gf_mul instances each). The decoder adds
16 multipliers for its row coefficients and 32 in the inverter. A shared array with an arbiter
at stripe granularity would give each role half of 32 bytes per cycle while both are in use,
which is the normal case of a MIGRATE, so it cannot meet the rate of either role.

Each parity row of a bank is a pair of 256 x 256 single-port RAMs (en_ram_sp), one for even and
one for odd words, so a RAM address holds a 64-byte row. A bank is two such pairs for each of the
four rows, and the two banks use 16 macros. An even word reads its row pair, and the following odd
word writes both words back. The write data is the product for the first column of the stripe
(column 0 for the encoder, the lowest survivor for a rebuild) and the product added to the read
data for later columns. Reads and writes of a stripe therefore alternate on the RAMs at one word
per cycle. A row pair is written back before the next pair is read, and the next column starts at
word 0 only after the last pair of the previous column was written, so no read sees stale data.
Only rows below m (encoder, check) or e (rebuild) are accessed.

Banks
-----

Each bank is free, filling, full or draining, and records the role that took it. The first word of
a stripe takes a free bank. When the stripe's last pair has been written, the bank is full, except
after a check, which frees it. Each role has its own drain, which takes the full bank of its role,
reads one row pair every cycle that its four-entry pair buffer has room, and frees the bank with
the read of the last pair of the last row. The pair buffer sends the even and then the odd word of
every pair. ``enc_dat_ready`` and ``dec_dat_ready`` are low only at the first word of a stripe that
finds no bank it may take (or, for the decoder, no context or no room for a check result).

The encoder role owns bank 0 and the decoder role bank 1. A role takes its own bank when it is
free. It borrows the other bank only while the other role is idle (``dec_busy`` low for the
encoder, ``enc_busy`` low for the decoder) and not asking for a bank in the same cycle. A stripe
holds its bank from its first word to the end of its drain, and lowering or raising the busy
inputs never takes a bank away. ``enc_borrow`` is high while the encoder holds bank 1. The decoder
admits a check stripe only while fewer than four check results are owed, so the result buffer
never overflows.

Registers
---------

The profile page of profile c is at 0x4000 + 0x100 * c. The unit decodes CFG at offset 0x00 and
the sixteen COEF words at 0x40 to 0x7F. Address bits 1:0 are ignored. The response follows the
request by one cycle.

====== ====== ==============================================================================
Offset Name   Stored
====== ====== ==============================================================================
0x00   CFG    bits 4:0 k, bits 10:8 m and bits 18:16 l; other bits read as zero
0x40   COEF   four coefficients per word, c(r, j) in byte j % 4 of the word at
              0x40 + 16 * r + 4 * (j / 4)
====== ====== ==============================================================================

A profile is valid when 1 <= k <= 16, m <= 4 and l <= m. All registers reset to zero.

Files
-----

=================== ===========================================================================
File                Contents
=================== ===========================================================================
en_rs.v             registers instance, encoder pipeline, bank arbitration, banks, check results
en_rs_regs.v        profile registers and the cache flush on a write
en_rs_dec.v         command setup, contexts and the decoder pipeline
en_rs_inv.v         4-by-4 Gauss-Jordan inverter, one pivot column at a time
en_rs_ginv.v        inverse table over GF(2^8), generated by en_rs_ginv.py
en_rs_cache.v       four-entry inverse cache
en_rs_drain.v       bank drain and pair buffer, one instance per role
=================== ===========================================================================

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
- REQ-RS-014: ``prof_cfg_valid`` of a profile is low whenever k is outside 1 to 16 or m is above 4.
- REQ-RS-015: CFG reads return l in bits 18:16 and ``prof_cfg_l`` gives it. ``prof_cfg_valid`` is
  low when l is above m, and high when 1 <= k <= 16 and l <= m <= 4.
- REQ-RS-016: bit j of row r of a profile's ``prof_support`` is set exactly when j is below the
  profile's k and c(r, j) reads non-zero, from the cycle after every accepted write on, and every
  bit is zero after reset.
- REQ-RS-020: a bank is never written while it still owes parity reads of an earlier stripe.
- REQ-RS-021: while ``dec_busy`` is high no encoder stripe starts in bank 1.
- REQ-RS-022: a stripe fills one bank while the previous stripe drains from the other.
- REQ-RS-030: a rebuild sends on ``dec_par`` one row of ``words`` words for every erased data shard,
  lowest shard first, each equal to the erased unit with zeros past its end, with ``row`` counting
  the erased shards from 0 and ``last`` on the final word of each row. This holds for every
  erasure count from 1 to 4, for erasures among data and parity shards together, and for
  survivor sets of parity shards only.
- REQ-RS-031: a check sends exactly one ``dec_chk`` entry per stripe and no ``dec_par`` word, and bit
  r of ``bad`` is set exactly when r < m and the sum of row r over the data units with their
  coefficients and parity unit r is not zero.
- REQ-RS-032: the first column of a decoder stripe replaces the bank contents, whichever shard it
  is, and later columns add to them.
- REQ-RS-033: the cache returns the inverse of a pattern (profile, ``erase``, ``surv``) that is
  among the last four inserted and not flushed. A miss inserts into the first free entry, or else
  replaces the entry inserted longest ago.
- REQ-RS-034: an accepted write to a profile page removes that profile's cache entries, so the next
  rebuild of a pattern cached before the write is solved again with the new coefficients.
- REQ-RS-035: the context of a stripe is ready 2 cycles after its ``dec_cmd`` handshake for a
  check or a cache hit, and 19 cycles after it for a miss.
- REQ-RS-036: ``dec_dat_ready`` is low only at the first word of a stripe while its context is not
  ready, no bank can be taken, or four check results are owed. Both roles take a word every cycle
  at the same time.
- REQ-RS-037: the decoder takes bank 1 when it is free and bank 0 only while ``enc_busy`` is low
  and the encoder does not ask for a bank in the same cycle. The encoder takes bank 0 when it is
  free and bank 1 only while ``dec_busy`` is low and the decoder does not ask for a bank in the
  same cycle.
- REQ-RS-038: a bank is never written while it still owes reads of an earlier stripe of either
  role, two roles never access one bank in the same cycle, and no drain reads a bank that owes
  nothing.
- REQ-RS-039: while ``enc_busy`` is high no decoder stripe starts in bank 0, and while ``dec_busy``
  is high no encoder stripe starts in bank 1.
- REQ-RS-040: a decoder stripe fills one bank while the previous decoder stripe drains from the
  other, and the encoder can do the same with bank 1 borrowed.
- REQ-RS-041: results of each role leave in the order of its stripes, with backpressure on
  ``enc_par``, ``dec_par`` and ``dec_chk`` at any time.
- REQ-RS-042: after a reset in mid-stripe both banks are free, no output is valid, the cache is
  empty and every register reads zero, and a stream started afterwards gives the expected
  results.
- REQ-RS-043: every ``dec_cmd`` gets exactly one ``dec_solve_valid`` pulse, after its handshake and
  before the next one. ``dec_singular`` is set exactly when the e-by-e matrix of a rebuild is
  singular, and then every ``dec_par`` word of the stripe is zero and the pattern is not cached.
- REQ-RS-044: the inverse table gives the multiplicative inverse over GF(2^8) with the polynomial
  0x11D of every nonzero input, and zero for zero.
- REQ-RS-045: a rebuild whose ``surv`` holds the e parity shards of the chosen rows and any set of
  data shards outside ``erase`` that includes every shard with a non-zero coefficient in a chosen
  row gives the erased units as REQ-RS-030 requires, with only the columns of ``surv`` sent.
- REQ-RS-046: a rebuild whose matrix M has a zero in column 0 of row r_1, or meets a zero pivot in
  a later column, takes its pivot from a lower row and gives the erased units, and
  ``dec_singular`` is set for exactly the LRC patterns whose chosen rows have no inverse.

Verification
------------

The testbench dv/unit/en_rs/en_rs_tb.sv runs the encoder role alone. It loads eight profiles with
random Cauchy matrices, k from 1 to 16 and m from 0 to 4, and checks register read-back, refused
writes to busy profiles and unmapped offsets. CFG of profile 3 is then written with every m and l
from 0 to 7, and each write is read back and compared with ``prof_cfg_l`` and ``prof_cfg_valid``.
The same profile is loaded as RS(16,4) and rewritten as LRC(12,2,2) over columns 0 to 11 only, so
its supports must drop shards 12 to 15, and two writes to it while it is busy must leave them
alone. It then streams stripes of all three unit sizes, full and short, with random gaps on both
streams, and compares every parity word with values computed by the galois package. The first
quarter of the stream runs with ``dec_busy`` high. A shadow of the k, l and COEF registers, written
on every accepted write, is compared with ``prof_cfg_l`` and ``prof_support`` on every cycle of
the run, and a reset at the end must clear both.

The testbench dv/unit/en_rs/en_rs_dec_tb.sv runs both roles at once from
dv/unit/en_rs/en_rs_dec_gen.py, which draws random Cauchy profiles (k from 1 to 16, m from 1 to
4), encodes the data units with galois and compares every rebuilt word with the original unit and
every check entry with the syndrome galois computes. The stream opens with a fixed cache sequence
on one profile (four misses, a hit, the oldest entry replaced and missed again), then rebuilds a
pattern twice, reloads the profile with a new matrix at a barrier and rebuilds the pattern again.
It then loads the same profile with coefficients that are not a Cauchy matrix (two equal columns
and a zero column), rebuilds three patterns whose matrix galois finds singular, one of them twice,
and one that is not, and reloads a Cauchy matrix. Every setup result is compared with the
singular flag that galois gives. It goes on with every erasure count over data and parity shards,
survivor sets of parity only, clean checks and checks with one corrupted data or parity unit, and
a random mix of full and short stripes. The expected hit or miss of every rebuild comes from a model of the cache and is compared
with the setup. The busy inputs step through all four combinations while either source pauses at
stripe boundaries now and then, so that both roles borrow. The testbench fails on a stall inside a
stripe of either role, on a borrow against the busy inputs, when either role never fills one bank
beside its own drain, and when a setup takes longer than REQ-RS-035 allows. A profile reload at a
barrier may leave COEF words as they were.

dv/unit/en_rs/en_rs_lrc_gen.py runs the same stream and then loads profile 7 with the LRC(12,2,2)
test profile of the test data document. Every rebuild takes its survivor set from the repair plan
of ``dv/model/enmodel/lrc.py`` and streams only those columns. The profile is first loaded as
RS(16,4) and rewritten to LRC(12,2,2) with columns 12 to 15 left as they were, and E = {3} is
rebuilt from shards 0, 1, 2, 4, 5 and 12, followed by E = {0, 1, 6}. On a clean load it rebuilds
E = {3} and E = {8} from six units, E = {0, 1, 6} and five more patterns whose first pivot is zero
in row index order (with lost parity shards among them), and the singular pattern {0, 1, 6, 7}
twice, which must set ``dec_singular``, give zero words and miss the cache both times. It ends with
every pattern of one to four erased shards whose plan rebuilds a data shard, 2,236 solvable and 13
singular, on two-word units.

============================ =========================================================
Test                         Stimulus
============================ =========================================================
en_rs_encode, _encode_long   encoder role, 40 and 80 stripes
en_rs_decode                 both roles, 90% input and 85% output rate
en_rs_decode_slow            both roles, 60% input and 40% output rate
en_rs_decode_reset           reset in mid-stripe of both roles, then the whole stream
en_rs_decode_flush           a coefficient write swept from 4 cycles before to 23 after
                             a missing rebuild's command, then the pattern rebuilt again
en_rs_decode_swap            the stream of en_rs_decode, then 3-by-3 and 4-by-4 erased
                             blocks with a zero pivot in column 1 or 2, so the inverter
                             takes its pivot from a lower row
en_rs_decode_lrc             the stream of en_rs_decode, then the LRC(12,2,2) rebuilds
                             from the survivor sets of the repair plan
en_rs_ginv                   the inverse table alone, all 256 inputs against galois
============================ =========================================================

The bound checker dv/checkers/en_rs_chk.sv holds the handshake assertions of all six streams, the
legality of commands and column streams, the bank state and role of every write and drain read,
the owed-read count of each bank for both roles, the borrowing rule and the room in the pair and
check result buffers. A rebuild command is legal with one to four erased data shards below k,
``surv`` apart from ``erase``, exactly e parity shards in ``surv`` and no shard at or above k + m
(``a_cmd_rebuild_legal``). ``a_cmd_rebuild_reads`` also requires every data shard outside ``erase``
that a chosen row reads, by ``prof_support``, to be in ``surv``.

The proof in formal/en_rs/ uses LANES = 1 and WORD_W = 2, so units of up to four words, and legal
column streams and held commands as assumptions. Commands, profiles and register writes are
otherwise free. It shows REQ-RS-020, REQ-RS-021, REQ-RS-038 and REQ-RS-039 with a shadow count of
owed reads per bank for both roles, together with the room in both pair buffers. In every run the
singular flag of the inverter is cut to a free input. This removes the inverter's data from the
model and lets the cache insert or skip any solved pattern, so the runs cover more behaviour than
the design has. The room in the check result buffer (``a_chk_room``) needs an invariant over the
check stripes in flight, which the unbounded engine does not find in ten minutes, so it is
removed from that run and holds in the bounded run and in simulation. A rebuild stripe first owes
reads at step 28, so the bounded run needs a depth of at least 29 to reach the decoder drain.
Each file runs one task on one core.

================ ======================== ============================================================
File             Engine                   Result
================ ======================== ============================================================
en_rs.sby        abc pdr                  ten properties pass, unbounded, in 3 minutes
en_rs_bmc.sby    smtbmc bitwuzla -rwl 1   all eleven properties pass to depth 29, in 6.5 minutes at
                                          bitwuzla's default rewrite level of 2, and with about a
                                          quarter less CPU at level 1 (doc/verification.rst, "Proof
                                          engines")
en_rs_cover.sby  smtbmc bitwuzla          the decoder borrows bank 0 at step 8, both banks owe reads
                                          at step 9, and one bank for each role at step 28, in 5
                                          minutes
================ ======================== ============================================================
