dv/tb/tests/top_err_cq.sv
-f dv/tb/tb_top.f
