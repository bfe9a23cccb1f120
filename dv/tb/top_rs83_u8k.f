dv/tb/tests/top_rs83_u8k.sv
-f dv/tb/tb_top.f
