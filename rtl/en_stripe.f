+incdir+rtl/include
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_32p.v
rtl/common/en_pack.v
rtl/en_stripe/en_stripe_wr.v
rtl/en_stripe/en_stripe.v
