dv/tb/tests/top_no_buffer.sv
-f dv/tb/tb_top.f
