+incdir+rtl/include
rtl/common/en_pack.v
dv/checkers/en_pack_chk.sv
dv/unit/common/pack_harness.sv
dv/unit/common/tb_en_pack.sv
