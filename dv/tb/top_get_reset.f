dv/tb/tests/top_get_reset.sv
-f dv/tb/tb_top.f
