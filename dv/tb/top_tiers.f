dv/tb/tests/top_tiers.sv
-f dv/tb/tb_top.f
