dv/tb/tests/top_scrub.sv
-f dv/tb/tb_top.f
