dv/tb/tests/top_migrate_too_large.sv
-f dv/tb/tb_top.f
