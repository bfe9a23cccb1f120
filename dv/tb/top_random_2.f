dv/tb/tests/top_random_2.sv
-f dv/tb/tb_top.f
