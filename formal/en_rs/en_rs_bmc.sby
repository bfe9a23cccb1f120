[options]
mode bmc
vcd off
depth 29

[engines]
# rewrite level 1 of bitwuzla instead of 2 saves about a quarter of the CPU at the last steps
smtbmc bitwuzla -rwl 1

[script]
read_slang -DFORMAL -I. en_defs.vh en_ram_sp.v en_fifo.v en_gf_mul.v en_rs_ginv.v en_rs_inv.v en_rs_cache.v en_rs_regs.v en_rs_dec.v en_rs_drain.v en_rs.v en_rs_formal.sv --top en_rs_formal
prep -top en_rs_formal
cutpoint c:*u_inv.out_singular
opt_clean

[files]
../../rtl/include/en_defs.vh
../../rtl/common/en_ram_sp.v
../../rtl/common/en_fifo.v
../../rtl/common/en_gf_mul.v
../../rtl/en_rs/en_rs_ginv.v
../../rtl/en_rs/en_rs_inv.v
../../rtl/en_rs/en_rs_cache.v
../../rtl/en_rs/en_rs_regs.v
../../rtl/en_rs/en_rs_dec.v
../../rtl/en_rs/en_rs_drain.v
../../rtl/en_rs/en_rs.v
en_rs_formal.sv
