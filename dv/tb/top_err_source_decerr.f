dv/tb/tests/top_err_source_decerr.sv
-f dv/tb/tb_top.f
