+incdir+rtl/include
-f rtl/en_merge.f
dv/checkers/en_merge_chk.sv
dv/unit/en_merge/tb_en_merge.sv
