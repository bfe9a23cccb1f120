dv/tb/tests/top_dr2.sv
-f dv/tb/tb_top.f
