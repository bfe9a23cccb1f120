dv/tb/tests/top_disable_inflight.sv
-f dv/tb/tb_top.f
