dv/tb/tests/top_get_reload.sv
-f dv/tb/tb_top.f
