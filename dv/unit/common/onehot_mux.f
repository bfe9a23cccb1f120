+incdir+rtl/include
rtl/common/en_onehot_mux.v
dv/checkers/en_onehot_mux_chk.sv
dv/unit/common/tb_en_onehot_mux.sv
