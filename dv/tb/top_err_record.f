dv/tb/tests/top_err_record.sv
-f dv/tb/tb_top.f
