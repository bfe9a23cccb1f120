dv/tb/tests/top_get_unrecoverable.sv
-f dv/tb/tb_top.f
