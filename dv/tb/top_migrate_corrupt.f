dv/tb/tests/top_migrate_corrupt.sv
-f dv/tb/tb_top.f
