dv/tb/tests/top_rs42_u4k.sv
-f dv/tb/tb_top.f
