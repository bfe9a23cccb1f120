dv/tb/tests/top_perf_raw.sv
-f dv/tb/tb_top.f
