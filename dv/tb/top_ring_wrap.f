dv/tb/tests/top_ring_wrap.sv
-f dv/tb/tb_top.f
