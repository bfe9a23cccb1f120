+incdir+rtl/include
-f dv/macros.f
-f rtl/en_get.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_pipe_chk.sv
dv/checkers/en_pack_chk.sv
dv/checkers/en_ram_sp_chk.sv
dv/checkers/en_hfd_chk.sv
dv/checkers/en_hfd_dec_chk.sv
dv/checkers/en_hfd_desc_chk.sv
dv/checkers/en_hfd_frame_chk.sv
dv/checkers/en_hfd_read_chk.sv
dv/checkers/en_hfd_rebuild_chk.sv
dv/checkers/en_hfd_sym_chk.sv
dv/checkers/en_hfd_table_chk.sv
dv/checkers/en_hfd_table_class_chk.sv
dv/checkers/en_get_arc_chk.sv
dv/unit/en_get/arc/tb_en_get_arc.sv
