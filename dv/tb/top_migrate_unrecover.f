dv/tb/tests/top_migrate_unrecover.sv
-f dv/tb/tb_top.f
