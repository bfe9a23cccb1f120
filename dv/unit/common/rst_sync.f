+incdir+rtl/include
rtl/common/en_rst_sync.v
dv/checkers/en_rst_sync_chk.sv
dv/unit/common/tb_en_rst_sync.sv
