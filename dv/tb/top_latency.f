dv/tb/tests/top_latency.sv
-f dv/tb/tb_top.f
