dv/tb/tests/top_perf.sv
-f dv/tb/tb_top.f
