+incdir+rtl/include
-f dv/macros.f
-f rtl/en_hfd.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_hfd_table_class_chk.sv
dv/checkers/en_hfd_table_chk.sv
dv/checkers/en_hfd_sym_chk.sv
dv/checkers/en_hfd_dec_chk.sv
dv/unit/en_hfd/tb_en_hfd_dec.sv
