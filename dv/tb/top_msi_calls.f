dv/tb/tests/top_msi_calls.sv
-f dv/tb/tb_top.f
