dv/tb/tests/top_err_shard.sv
-f dv/tb/tb_top.f
