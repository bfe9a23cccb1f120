+incdir+rtl/include
-f dv/macros.f
-f rtl/en_host.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_host_chk.sv
dv/checkers/en_host_ctx_chk.sv
dv/checkers/en_host_fetch_chk.sv
dv/checkers/en_host_cpl_chk.sv
dv/unit/en_host/tb_en_host.sv
