+incdir+rtl/include
rtl/common/en_fifo.v
rtl/common/en_ram_1r1w.v
rtl/en_tier/en_tier_adm.v
rtl/en_tier/en_tier_refill.v
rtl/en_tier/en_tier_pool_regs.v
rtl/en_tier/en_tier_pool.v
rtl/en_tier/en_tier.v
