[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top en_common_formal en_fifo.v en_arb_rr.v en_arb_wrr.v en_pack.v en_realign.v en_ram_1r1w.v en_common_formal.sv
prep -top en_common_formal

[files]
../../rtl/common/en_fifo.v
../../rtl/common/en_ram_1r1w.v
../../rtl/common/en_arb_rr.v
../../rtl/common/en_arb_wrr.v
../../rtl/common/en_pack.v
../../rtl/common/en_realign.v
en_common_formal.sv
