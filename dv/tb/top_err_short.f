dv/tb/tests/top_err_short.sv
-f dv/tb/tb_top.f
