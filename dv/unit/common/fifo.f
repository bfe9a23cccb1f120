+incdir+rtl/include
-f dv/macros.f
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_fifo_chk.sv
dv/unit/common/fifo_harness.sv
dv/unit/common/tb_en_fifo.sv
