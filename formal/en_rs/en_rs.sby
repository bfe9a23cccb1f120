[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. en_defs.vh en_ram_sp.v en_fifo.v en_gf_mul.v en_rs.v en_rs_formal.sv --top en_rs_formal
prep -top en_rs_formal

[files]
../../rtl/include/en_defs.vh
../../rtl/common/en_ram_sp.v
../../rtl/common/en_fifo.v
../../rtl/common/en_gf_mul.v
../../rtl/en_rs/en_rs.v
en_rs_formal.sv
