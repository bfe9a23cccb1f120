dv/tb/tests/top_disable_get.sv
-f dv/tb/tb_top.f
