dv/tb/tests/top_get_clean.sv
-f dv/tb/tb_top.f
