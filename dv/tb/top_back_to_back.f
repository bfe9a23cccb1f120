dv/tb/tests/top_back_to_back.sv
-f dv/tb/tb_top.f
