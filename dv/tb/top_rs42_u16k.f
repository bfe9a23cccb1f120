dv/tb/tests/top_rs42_u16k.sv
-f dv/tb/tb_top.f
