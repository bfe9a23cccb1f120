dv/tb/tests/top_deep.sv
-f dv/tb/tb_top.f
