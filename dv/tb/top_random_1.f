dv/tb/tests/top_random_1.sv
-f dv/tb/tb_top.f
