+incdir+rtl/include
-f dv/macros.f
-f rtl/en_dma.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_pipe_chk.sv
dv/checkers/en_onehot_mux_chk.sv
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_ram_sp_chk.sv
dv/checkers/en_dma_tagq_chk.sv
dv/checkers/en_dma_rd_buf_chk.sv
dv/checkers/en_dma_chk.sv
dv/unit/en_dma/en_dma_axi_mem.sv
dv/unit/en_dma/tb_en_dma.sv
