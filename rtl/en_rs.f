+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_fifo.v
rtl/common/en_ram_1r1w.v
rtl/common/en_gf_mul.v
rtl/en_rs/en_rs_ginv.v
rtl/en_rs/en_rs_inv.v
rtl/en_rs/en_rs_cache.v
rtl/en_rs/en_rs_regs.v
rtl/en_rs/en_rs_dec.v
rtl/en_rs/en_rs_drain.v
rtl/en_rs/en_rs.v
