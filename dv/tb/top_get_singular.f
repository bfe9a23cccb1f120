dv/tb/tests/top_get_singular.sv
-f dv/tb/tb_top.f
