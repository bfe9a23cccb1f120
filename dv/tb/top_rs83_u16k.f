dv/tb/tests/top_rs83_u16k.sv
-f dv/tb/tb_top.f
