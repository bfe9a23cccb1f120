Enna-EC architecture
====================

Enna-EC runs on one clock and one reset. en_top holds the reset synchronizer and the units below,
connected by name. Every unit-to-unit stream is a valid/ready handshake: a transfer happens in a
cycle where both are high, and a producer holds its payload stable while valid is high and ready
low. Streams named "pulse" below have no ready and must be taken in the cycle they are valid.
Widths and codes come from ``rtl/include/en_defs.vh``.

Units
-----

========= ================================================================================
Unit      Job
========= ================================================================================
en_host   AXI4-Lite registers, 64 ring pairs, WRR queue arbiter, SQ fetch and decode, the
          16-entry job table, in-order completion per queue, coalescing and MSI
en_dma    the only AXI4 manager: client arbitration, burst splitting, 64 reads and 64 writes
          in flight over 16 IDs, byte packing of read streams, the SGL walker, per-job
          accounting and error attribution
en_tier   64-bit clock, 64 policies, admission, 16 pools with prefetched free rings
en_split  cuts the source into 64 KiB blocks and feeds the four compressors
en_lzc    LZ4 block compressor, 8 input bytes per cycle (four instances)
en_merge  takes blocks in dispatch order, writes block headers, emits the object stream
en_hfc    archive coder: passes plans and objects to en_stripe in plan order, and entropy codes
          the blocks of objects placed in an archive tier
en_stripe stripes the object stream over k data shards, shard CRCs, shard and record writes
en_rs     GF(2^8) encode (and later rebuild and check) datapath and coefficient RAM
en_get    GET, MIGRATE and SCRUB: record fetch, verify and decode passes, rebuild requests,
          block parsing, decompressor dispatch and order, destination writes
en_hfd    archive decoder inside en_get: gives archive blocks back in their LZ4 or raw form
en_lzd    LZ4 block decompressor, 16 output bytes per cycle (two instances)
========= ================================================================================

PUT flow
--------

en_host fetches an SQ entry, checks its fields, takes a job slot, announces the job to en_dma
(``job_start``) and passes it to en_tier (``adm``). en_tier evaluates the policy and either
completes the job at once (``tcpl``) or takes k + m buffers and sends a source plan to en_split
(``splan``), a write plan through en_hfc to en_stripe (``wplan``) and the buffer handles to
en_stripe (``whdl``). en_split
walks the source list through en_dma (``sgl_cmd``, ``sgl_seg``), gives each 64 KiB block to a free
compressor (``blk``) and issues that block's reads on the compressor's source stream. It pushes a
dispatch entry for every block to en_merge (``disp``). en_merge takes the blocks in dispatch order
from the named compressor (``binfo``, ``bdat``) and emits the object stream (``obj``). en_hfc
passes the object to en_stripe (``sobj``), with its blocks coded when the plan's tier entry has
FORMAT set, and counts the bytes it emits as the object's clen. en_stripe writes
the data units through en_dma, sends them to en_rs (``enc_dat``), writes the parity units that
en_rs returns (``enc_par``), writes the placement record and reports to en_host (``scpl``). en_host
waits until en_dma has no burst of the job outstanding, tells en_tier that the job's buffers are
released or returned (``jrel``) and writes the CQ entry.

A DMA error does not shorten any stream. en_dma marks the job failed (``job_err``), stops issuing
its bursts, delivers the remaining data of its read commands as zero beats flagged with ``err`` and
reports its write commands done with ``err`` without writing. Every unit therefore passes the job's
end through unchanged, and the job completes DMA_ERROR.

Unit interfaces
---------------

Control (en_host, en_tier, en_stripe, en_dma)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== =============== =================================================================
Stream          From -> to      Fields
=============== =============== =================================================================
adm             host -> tier    job, queue[5:0], len[31:0], ctime[63:0], policy[5:0], sgl[63:0],
                                sglcnt[15:0], rec[63:0]
tcpl            tier -> host    job, status[7:0]; only for jobs that take no buffers
splan           tier -> split   job, len[31:0], sgl[63:0], sglcnt[15:0]
wplan           tier -> hfc     job, k[4:0], m[2:0], l[2:0], profile[2:0], unit[1:0],
                                pool[3:0], tier[1:0], policy[5:0], len[31:0], ctime[63:0],
                                rec[63:0], mig, fmt; mig is set for a MIGRATE, whose object
                                comes on ``mobj``, fmt is FORMAT of the chosen tier entry, and
                                k, m and l are those of the profile at admission
hplan           hfc -> stripe   the fields of ``wplan``, in plan order; en_stripe writes fmt
                                into record byte 32 and l into byte 33
whdl            tier -> stripe  handle[63:0], last; k + m handles after each wplan, data
                                shards first
scpl            stripe -> host  job, tier, profile, unit, pool, k, m, clen[31:0]; after the
                                record write command is accepted
jrel (pulse)    host -> tier    job, abort; once per job that took buffers, when en_dma reports
                                it idle: abort = 0 releases the buffers to software, abort = 1
                                returns them to the pool
job_start       host -> dma     job; pulse when a job slot is taken, clears the job's error
(pulse)
job_busy        dma -> host     16-bit vector: the job has a command queued or a burst
                                outstanding
job_err         dma -> all      16-bit vector: the job had SLVERR, DECERR or a short list
split_short     split -> dma    job; pulse when a job's source list ends before len
(pulse)
prof_busy       tier -> rs      8-bit vector: a job in flight uses the profile
prof_cfg        rs -> tier,     per profile k[4:0], m[2:0], l[2:0], valid
                get
prof_support    rs -> get       512 bits, 16 per parity row of each profile: the data shards
                                below k whose coefficient in the row is not zero
=============== =============== =================================================================

Register access
~~~~~~~~~~~~~~~

en_host decodes the AXI4-Lite port. It forwards accesses to 0x0010 - 0x001B, 0x2000 - 0x2FFF and
0x3000 - 0x33FF to en_tier (``treg``) and to 0x4000 - 0x47FF to en_rs (``creg``). A forwarded
access is a request pulse (valid, write, addr[15:0], wdata[31:0]) with at most one outstanding, and
a response pulse (done, rdata[31:0], err) one or more cycles later.

DMA clients
~~~~~~~~~~~

en_dma serves six read clients and three write clients. Each client has a fixed AXI ID.

====== ===== ========= ================================================
Client Kind  AXI ID    User
====== ===== ========= ================================================
0      read  0         en_host SQ fetch
1      read  1         en_tier free-ring refill
2-5    read  3-6       en_split source stream of compressor 0-3
sgl0   read  2         SGL walker port 0, source lists of en_split
sgl1   read  11        SGL walker port 1, destination lists of en_get
0      write 0         en_host CQ entries and MSI
1      write 1         en_stripe data shards and placement record
2      write 2         en_stripe parity shards
====== ===== ========= ================================================

A read client issues commands (``rd_cmd``: addr[63:0], len[23:0] in bytes, job, tagged, eop). The
bytes of consecutive commands are packed into one stream of 64-byte beats (``rd_dat``, pulse:
data[511:0], bytes[6:0], eop, err). Every beat is full except the last beat of a command with eop
set, which carries the remaining bytes in its low lanes. A client returns one credit
(``rd_credit``, pulse) for every beat it frees. en_dma starts each client with a credit count given
by a parameter and issues a burst only when the client has credit for every beat the burst can
produce.

A write client issues commands (``wr_cmd``: addr[63:0], len[12:0] in bytes up to 4096, job,
tagged) and their data (``wr_dat``: data[255:0], last) in 32-byte words, low bytes first. A command
of more than 32 bytes starts 64-byte aligned. A command of up to 32 bytes may start anywhere that
keeps it inside one 64-byte line. en_dma reports every command's completion in command order
(``wr_done``, pulse: err) once all of its bursts have their B response.

The SGL walker inside en_dma has two ports, port 0 for the source lists of en_split and port 1 for
the destination lists of en_get. Each port takes (``sgl_cmd``: addr, cnt[15:0], job) and returns
the list's segments (``sgl_seg``: addr[63:0], len[31:0], last, err) in list order, up to one per
cycle. Each port is a read client of its own, so a stalled consumer on one port never holds the
other.

Compressor path
~~~~~~~~~~~~~~~

=============== =============== ===============================================================
Stream          From -> to      Fields
=============== =============== ===============================================================
blk[i]          split -> lzc i  job, tag[2:0], len[16:0]; the block's bytes then arrive on
                                source stream i, ending with eop
src[i]          dma -> lzc i    read client 2 + i data and credit (see DMA clients)
disp            split -> merge  eng[1:0], job, tag[2:0], last; one entry per block, in dispatch
                                order
taken (pulse)   merge -> split  a block has been taken by en_merge
binfo[i]        lzc i -> merge  job, tag, slen[16:0], raw, crc[31:0]; a finished block
bdat[i]         lzc i -> merge  data[255:0], last; ceil(slen / 32) words of the payload
obj             merge -> hfc    data[255:0], bytes[5:0] (1 to 32), last, job, clen[31:0] (valid
                                with last); headers and payloads packed without gaps
sobj            hfc -> stripe   as ``obj``; the object of a plan with mig = 0 as stored, clen
                                counted by en_hfc
smobj           hfc -> stripe   as ``sobj``; the object of a plan with mig = 1
=============== =============== ===============================================================

Encoder
~~~~~~~

=============== =============== ===============================================================
Stream          From -> to      Fields
=============== =============== ===============================================================
enc_dat         stripe -> rs    data[255:0], col[3:0] (data shard), word[8:0] (32-byte word
                                in the unit), profile[2:0], m[2:0], last, words[9:0]; last
                                marks the stripe's final data word and carries the parity
                                length in words
enc_par         rs -> stripe    data[255:0], row[1:0], last; m rows of ``words`` words after
                                each stripe, rows in order, last on the final word of each row
=============== =============== ===============================================================

en_rs writes the products of column 0 into its accumulator bank and adds later columns to it, so
unit 0, which is the longest unit of every stripe, clears the bank. A stripe's data enters one bank
while the previous stripe's parity drains from the other.

Read path
~~~~~~~~~

en_host passes GET, MIGRATE and SCRUB entries to en_get, which owns them until their completion.
en_get is built from a control part (``en_get_ctl``: record fetch, verify pass, decode passes,
rebuild requests, rebuilt-shard CRCs, scrub reports, MIGRATE and the completion), the archive
decoder en_hfd with its glue (``en_get_arc``) and an output part (``en_get_out``: block parsing,
decompressor dispatch, order restore, block CRC check and the destination writes). The two en_lzd
instances sit in en_top beside en_get.

=============== =============== ===============================================================
Stream          From -> to      Fields
=============== =============== ===============================================================
gadm            host -> get     job, queue[5:0], op[7:0], rec[63:0], sgl[63:0], sglcnt[15:0],
                                erase[19:0], aux[63:0], auxlen[31:0]
gcpl            get -> host     job, status[7:0], tier[1:0], profile[2:0], unit[1:0],
                                pool[3:0], clen[31:0], len[31:0], result[63:0], rel; rel is
                                set when the job took buffers from en_tier (MIGRATE)
gprof_busy      get -> rs       8-bit vector: a read-path job in flight uses the profile; ORed
                                with the vector of en_tier
dec_busy        get -> rs       the decoder role has a job in progress
enc_busy        stripe, get ->  the encoder role has an object in progress: en_stripe's
                rs              ``enc_busy`` ORed in en_top with ``mig_busy`` of en_get, which
                                is high for a whole MIGRATE, so both roles stay in progress
                                from its start to its end
dec_cmd         get -> rs       check, profile[2:0], erase[15:0], surv[19:0]; one command
                                before the columns of every stripe
dec_dat         get -> rs       data[255:0], col[4:0] (shard), word[8:0], last, words[9:0];
                                columns in increasing shard order, each exactly ``words`` words
                                long, zero words past a unit's end
dec_par         rs -> get       data[255:0], row[1:0], last; rebuild only: one row of ``words``
                                words for every bit of erase, lowest shard first
dec_chk         rs -> get       bad[3:0]; check only: one entry per stripe, the parity rows
                                whose sum is not zero
dec_solve       rs -> get       singular; a valid pulse without ready at the end of the setup
                                of every command, before the next command is taken
gjob            ctl -> out      job, sgl[63:0], sglcnt[15:0], len[31:0]; one per GET that
                                passed its verify pass
bstr            ctl -> arc      data[255:0], bytes[5:0] (1 to 32), last, mig, job; the stored
                                object of a GET or MIGRATE in byte order, cut at clen, last on
                                its end
gstr            arc -> out      data[255:0], bytes[5:0] (1 to 32), last, bad; the object of a
                                GET after en_hfd in full words except the last, bad on the
                                last word when en_hfd rejected one of its blocks
gend            out -> ctl      job, status[7:0] (OK, DATA_CORRUPT); every destination write
                                of the job has been done
lblk[i]         get -> lzd i    clen[16:0], ulen[16:0]; stored payload length and the
                                uncompressed length from the block header
ldin[i]         get -> lzd i    data[255:0], bytes[5:0] (1 to 32), last; the payload, low bytes
                                first
ldout[i]        lzd i -> get    data[255:0], bytes[5:0] (0 to 32), last, err[2:0]; the decoded
                                block, err valid with last
madm            get -> tier     job, policy[5:0], len[31:0], ctime[63:0], clen[31:0],
                                tier[1:0], rec[63:0], fmt; MIGRATE re-evaluation and
                                allocation, with the record's fields, tier and format and
                                rec = aux. A record of the archive format is sized as a PUT
mres            tier -> get     job, status[7:0], tier[1:0], profile[2:0], unit[1:0], pool[3:0],
                                k[4:0], m[2:0], fmt; status OK, UNCHANGED, INVALID, TOO_LARGE,
                                POOL_ERROR or NO_BUFFER. OK means k + m buffers were taken and
                                ``wplan`` (mig = 1, rec = aux) goes to en_hfc and ``whdl`` to
                                en_stripe. The other fields are defined for OK only
mobj            get -> hfc      as ``obj``; the object of a MIGRATE after en_hfd, with clen
                                counted at the output of en_hfd
mgo             get -> stripe   job, ok; once per MIGRATE answered OK, when its rebuilt-shard
                                CRCs are known and en_hfd has passed its object. ok = 0 when
                                one did not match, a read failed or en_hfd rejected a block
mdone           stripe -> get   job, ok, clen[31:0]; once per MIGRATE answered OK, in place of
                                ``scpl``. ok = 1 when the new record was written after ``mgo``
                                ok, and every shard write and the record write had OKAY. clen
                                is that of the new record
=============== =============== ===============================================================

en_get uses four read clients, port 1 of the SGL walker and two write clients of en_dma (see
``en_defs.vh``): the record fetch (ID 7), the verify pass (ID 8), decode phase A (ID 9), decode
phase B (ID 10), the destination list (ID 11), the destination writes (write ID 3) and the scrub
report (write ID 4).

Archive coders
~~~~~~~~~~~~~~

en_hfc and en_hfd recode blocks between the LZ4 or raw form and the archive form of the archive
format document, and pass every other block unchanged. Each serves one object at a time and keeps
the blocks of an object in order, so a block that passes waits for an older block that is being
coded. en_hfc takes every plan of en_tier in plan order and the plan's object from en_merge (mig =
0) or en_get (mig = 1), switching only at object boundaries as en_stripe does. It codes the blocks
when the plan's fmt is set. en_hfd takes the stored object of phase B and decodes the archive
blocks of every GET and of every MIGRATE into a tier with FORMAT clear. A MIGRATE into an archive
tier passes en_hfd unchanged and is coded again block by block in en_hfc.

============================ ============ ============ ===================
Call                         en_hfd       en_hfc       record byte 32
============================ ============ ============ ===================
PUT to an LZ4 tier           not used     passes       0
PUT to an archive tier       not used     codes        1
GET                          decodes      not used     read, not checked
MIGRATE to an LZ4 tier       decodes      passes       0
MIGRATE to an archive tier   passes       codes        1
SCRUB                        not used     not used     read, not checked
============================ ============ ============ ===================

A MIGRATE plan reaches en_hfc only after the MIGRATE's verify pass has passed, and its object is
then always streamed, so no plan can wait in en_hfc for an object that never comes. A block that
en_hfd rejects makes a GET complete DATA_CORRUPT, and a MIGRATE complete DATA_CORRUPT with ``mgo``
ok = 0, so no new record is written. Objects of LZ4 tiers pass both coders at 32 bytes per cycle
with a few cycles of latency. The activity vectors of both coders (``busy`` of en_hfc and
``hfd_busy`` of en_get) go to en_host, which registers them and shows them in the read-only
register ARC_BUSY.

The rebuild uses only the data shards. With erasure set E, the survivors are the k lowest-index
shards not in E, so a stripe with e erased data shards is rebuilt from k - e data units and the
lowest e parity units not in E. en_rs inverts the e-by-e matrix of those parity rows over the erased
columns, derives the coefficient of every survivor column for every erased row, and accumulates as
the encoder does. In a check (SCRUB) every data unit enters with its code coefficients and every
parity unit with coefficient 1 on its own row, so a clean stripe sums to zero in every row.

A decompressor takes a block (``lblk``) and its payload (``ldin``) and writes its output into its
history, from which it drains on ``ldout``. en_get makes ``ldout_ready`` high only for the engine
whose block is the oldest in flight, so the other engine's output waits in its own history. Every
block ends with exactly one ``ldout`` word with ``last``, which may carry no bytes. After an error
the engine drops the rest of that block's payload up to ``ldin`` last, ends the block with ``last``
and the error code, and is ready for the next block.

=================== ==== ================================================================
Error code          Code Case
=================== ==== ================================================================
OK                  0    the block decoded to exactly ulen bytes
OFFSET_ZERO         1    a match offset of 0
OFFSET_FAR          2    a match offset larger than the bytes produced so far
INPUT_SHORT         3    the payload ends inside a token, a length byte, literals or an
                         offset
OUTPUT_LONG         4    a literal run or match would write past ulen
OUTPUT_SHORT        5    the payload ends after a complete literal run with fewer than ulen
                         bytes produced
=================== ==== ================================================================

Memories
--------

Every array over 4,096 bits is an ASAP7 macro behind ``en_ram_sp`` (fakeram7_256x256, single port)
or ``en_ram_1r1w`` (fakeregfile, one read and one write port). Smaller arrays are flops.

========= ================= =========================================================
Unit      Memory            Organisation
========= ================= =========================================================
en_lzc    history           64 KiB, 8 x fakeram7_256x256, row-interleaved
en_lzc    position table    16 banks of 256 x 48 bits, 1R1W
en_lzc    output buffer     64 KiB, 8 x fakeram7_256x256
en_rs     parity banks      2 x 4 x 16 KiB, 16 x fakeram7_256x256 in pairs
en_lzd    history           64 KiB, 8 x fakeram7_256x256, row-interleaved
en_get    payload buffers   2 x 32 KiB, one per decompressor, 4 x fakeram7_256x256 each
en_hfc    block and output  2 x 64 KiB and 2 x 64 KiB, at most 32 x fakeram7_256x256
          buffers
en_hfd    block buffers     2 x 64 KiB, 16 x fakeram7_256x256
en_dma    read buffer       64 slots of 16 beats (64 KiB), 8 x fakeram7_256x256
en_tier   pool store        16 x 64 x 64 bits
en_tier   return store      320 x 64 bits
========= ================= =========================================================
