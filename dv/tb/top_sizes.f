dv/tb/tests/top_sizes.sv
-f dv/tb/tb_top.f
