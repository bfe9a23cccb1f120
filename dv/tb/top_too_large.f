dv/tb/tests/top_too_large.sv
-f dv/tb/tb_top.f
