dv/tb/tests/top_prod_refill.sv
-f dv/tb/tb_top.f
