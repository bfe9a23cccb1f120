dv/tb/tests/top_rs83_u4k.sv
-f dv/tb/tb_top.f
