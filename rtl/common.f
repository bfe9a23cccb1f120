rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_rst_sync.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_8.v
rtl/common/en_crc32c_32.v
rtl/common/en_crc32c_32p.v
rtl/common/en_gf_mul.v
rtl/common/en_arb_rr.v
rtl/common/en_arb_wrr.v
rtl/common/en_onehot_mux.v
rtl/common/en_pack.v
rtl/common/en_realign.v
