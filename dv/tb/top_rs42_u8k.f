dv/tb/tests/top_rs42_u8k.sv
-f dv/tb/tb_top.f
