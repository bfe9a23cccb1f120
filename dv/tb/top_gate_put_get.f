dv/tb/tests/top_gate_put_get.sv
-f dv/tb/tb_top.f
