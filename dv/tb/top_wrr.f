dv/tb/tests/top_wrr.sv
-f dv/tb/tb_top.f
