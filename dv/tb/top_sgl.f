dv/tb/tests/top_sgl.sv
-f dv/tb/tb_top.f
