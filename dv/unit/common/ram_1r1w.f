+incdir+rtl/include
-f dv/macros.f
rtl/common/en_ram_1r1w.v
dv/checkers/en_ram_1r1w_chk.sv
dv/unit/common/ram_1r1w_harness.sv
dv/unit/common/tb_en_ram_1r1w.sv
