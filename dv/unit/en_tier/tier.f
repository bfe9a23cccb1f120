+incdir+rtl/include
-f dv/macros.f
-f rtl/en_tier.f
dv/checkers/en_fifo_chk.sv
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_tier_refill_chk.sv
dv/checkers/en_tier_pool_chk.sv
dv/checkers/en_tier_chk.sv
dv/unit/en_tier/tb_en_tier.sv
