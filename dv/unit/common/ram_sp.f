+incdir+rtl/include
-f dv/macros.f
rtl/common/en_ram_sp.v
dv/checkers/en_ram_sp_chk.sv
dv/unit/common/ram_sp_harness.sv
dv/unit/common/tb_en_ram_sp.sv
