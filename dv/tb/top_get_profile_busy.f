dv/tb/tests/top_get_profile_busy.sv
-f dv/tb/tb_top.f
