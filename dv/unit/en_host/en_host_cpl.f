+incdir+rtl/include
rtl/common/en_fifo.v
rtl/common/en_arb_rr.v
rtl/en_host/en_host_cpl.v
dv/checkers/en_fifo_chk.sv
dv/checkers/en_arb_rr_chk.sv
dv/checkers/en_host_cpl_chk.sv
dv/unit/en_host/tb_en_host_cpl.sv
