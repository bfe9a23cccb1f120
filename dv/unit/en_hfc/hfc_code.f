+incdir+rtl/include
-f rtl/en_hfc.f
dv/checkers/en_pipe_chk.sv
dv/checkers/en_hfc_class_chk.sv
dv/checkers/en_hfc_hist_chk.sv
dv/checkers/en_hfc_build_chk.sv
dv/checkers/en_hfc_code_chk.sv
dv/unit/common/tb_expect_pkg.sv
dv/unit/en_hfc/tb_en_hfc_code.sv
