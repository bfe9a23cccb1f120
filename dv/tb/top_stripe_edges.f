dv/tb/tests/top_stripe_edges.sv
-f dv/tb/tb_top.f
