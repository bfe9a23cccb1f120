dv/tb/tests/top_migrate_shard_error.sv
-f dv/tb/tb_top.f
