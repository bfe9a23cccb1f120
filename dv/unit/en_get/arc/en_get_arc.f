+incdir+rtl/include
-f dv/macros.f
-f rtl/en_get.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_get_arc_chk.sv
dv/unit/en_get/arc/tb_en_get_arc.sv
