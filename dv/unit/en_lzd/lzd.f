+incdir+rtl/include
-f dv/macros.f
-f rtl/en_lzd.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_ram_sp_chk.sv
dv/checkers/en_lzd_chk.sv
dv/unit/common/tb_expect_pkg.sv
dv/unit/en_lzd/tb_en_lzd.sv
