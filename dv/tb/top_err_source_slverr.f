dv/tb/tests/top_err_source_slverr.sv
-f dv/tb/tb_top.f
