+incdir+rtl/include
rtl/common/en_realign.v
dv/checkers/en_realign_chk.sv
dv/unit/common/realign_harness.sv
dv/unit/common/tb_en_realign.sv
