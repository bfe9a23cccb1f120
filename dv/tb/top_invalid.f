dv/tb/tests/top_invalid.sv
-f dv/tb/tb_top.f
