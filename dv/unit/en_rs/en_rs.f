+incdir+rtl/include
-f dv/macros.f
-f rtl/en_rs.f
dv/checkers/en_ram_sp_chk.sv
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_fifo_chk.sv
dv/checkers/en_rs_chk.sv
dv/unit/en_rs/en_rs_tb.sv
