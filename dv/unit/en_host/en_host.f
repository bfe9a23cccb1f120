+incdir+rtl/include
-f rtl/en_host.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_host_chk.sv
dv/checkers/en_host_fetch_chk.sv
dv/checkers/en_host_cpl_chk.sv
dv/unit/en_host/tb_en_host.sv
