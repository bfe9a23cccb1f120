dv/tb/tests/top_get_corrupt.sv
-f dv/tb/tb_top.f
