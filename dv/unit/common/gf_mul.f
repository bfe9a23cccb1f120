+incdir+rtl/include
rtl/common/en_gf_mul.v
dv/unit/common/tb_en_gf_mul.sv
