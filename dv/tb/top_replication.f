dv/tb/tests/top_replication.sv
-f dv/tb/tb_top.f
