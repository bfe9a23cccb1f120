dv/tb/tests/top_err_sq.sv
-f dv/tb/tb_top.f
