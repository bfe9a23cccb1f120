dv/tb/tests/top_random_3.sv
-f dv/tb/tb_top.f
