dv/tb/tests/top_random_reset.sv
-f dv/tb/tb_top.f
