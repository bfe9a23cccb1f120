+incdir+rtl/include
rtl/common/en_arb_rr.v
rtl/common/en_arb_wrr.v
dv/checkers/en_arb_rr_chk.sv
dv/checkers/en_arb_wrr_chk.sv
dv/unit/common/arb_harness.sv
dv/unit/common/tb_en_arb_wrr.sv
