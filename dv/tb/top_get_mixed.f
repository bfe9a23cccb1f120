dv/tb/tests/top_get_mixed.sv
-f dv/tb/tb_top.f
