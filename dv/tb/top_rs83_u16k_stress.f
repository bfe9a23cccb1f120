dv/tb/tests/top_rs83_u16k_stress.sv
-f dv/tb/tb_top.f
