dv/tb/tests/top_msi.sv
-f dv/tb/tb_top.f
