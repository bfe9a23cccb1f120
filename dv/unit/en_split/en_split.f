+incdir+rtl/include
-f rtl/en_split.f
dv/checkers/en_split_chk.sv
dv/unit/en_split/tb_en_split.sv
