dv/tb/tests/top_get_dma_err.sv
-f dv/tb/tb_top.f
