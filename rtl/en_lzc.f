+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_pack.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_8.v
rtl/en_lzc/en_lzc_table.v
rtl/en_lzc/en_lzc_hist.v
rtl/en_lzc/en_lzc_parse.v
rtl/en_lzc/en_lzc_enc.v
rtl/en_lzc/en_lzc_out.v
rtl/en_lzc/en_lzc.v
