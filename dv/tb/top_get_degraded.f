dv/tb/tests/top_get_degraded.sv
-f dv/tb/tb_top.f
