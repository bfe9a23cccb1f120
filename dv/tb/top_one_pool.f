dv/tb/tests/top_one_pool.sv
-f dv/tb/tb_top.f
