+incdir+rtl/include
-f dv/macros.f
rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_pack.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_8.v
rtl/en_lzc/en_lzc_table.v
rtl/en_lzc/en_lzc_hist.v
rtl/en_lzc/en_lzc_parse.v
rtl/en_lzc/en_lzc_enc.v
rtl/en_lzc/en_lzc_out.v
rtl/en_lzc/en_lzc.v
dv/checkers/en_fifo_chk.sv
dv/checkers/en_pipe_chk.sv
dv/checkers/en_pack_chk.sv
dv/checkers/en_lzc_chk.sv
dv/checkers/en_ram_sp_chk.sv
dv/checkers/en_ram_1r1w_chk.sv
dv/unit/common/tb_expect_pkg.sv
dv/unit/en_lzc/tb_en_lzc.sv
