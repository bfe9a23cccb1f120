dv/tb/tests/top_err_list.sv
-f dv/tb/tb_top.f
