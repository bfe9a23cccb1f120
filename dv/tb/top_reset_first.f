dv/tb/tests/top_reset_first.sv
-f dv/tb/tb_top.f
