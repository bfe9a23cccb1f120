[options]
mode bmc
depth 64
multiclock off

[engines]
abc bmc3

[script]
read_slang -I . --top en_host_formal en_fifo.v en_arb_rr.v en_ram_1r1w.v en_host_regs.v en_host_ctx.v en_host_fetch.v en_host_cpl.v en_host.v en_host_formal.sv
prep -top en_host_formal
# the eight-queue build selects past its arrays, and the aig flow takes no undefined bits
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/en_defs.vh
../../rtl/common/en_fifo.v
../../rtl/common/en_arb_rr.v
../../rtl/common/en_ram_1r1w.v
../../rtl/en_host/en_host_regs.v
../../rtl/en_host/en_host_ctx.v
../../rtl/en_host/en_host_fetch.v
../../rtl/en_host/en_host_cpl.v
../../rtl/en_host/en_host.v
en_host_formal.sv
