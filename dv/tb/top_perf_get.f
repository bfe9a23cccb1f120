dv/tb/tests/top_perf_get.sv
-f dv/tb/tb_top.f
