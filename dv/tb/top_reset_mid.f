dv/tb/tests/top_reset_mid.sv
-f dv/tb/tb_top.f
