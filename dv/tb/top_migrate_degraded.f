dv/tb/tests/top_migrate_degraded.sv
-f dv/tb/tb_top.f
