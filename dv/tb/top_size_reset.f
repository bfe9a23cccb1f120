dv/tb/tests/top_size_reset.sv
-f dv/tb/tb_top.f
