-f dv/macros.f
-f rtl/en_get.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_pack_chk.sv
dv/checkers/en_realign_chk.sv
dv/checkers/en_crc32c_32p_chk.sv
dv/checkers/en_pipe_chk.sv
dv/checkers/en_get_out_chk.sv
dv/unit/en_get/out/tb_en_get_out.sv
