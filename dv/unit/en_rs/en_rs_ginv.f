+incdir+rtl/include
rtl/en_rs/en_rs_ginv.v
dv/unit/en_rs/tb_en_rs_ginv.sv
