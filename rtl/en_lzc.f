rtl/en_lzc/en_lzc_table.v
rtl/en_lzc/en_lzc_hist.v
rtl/en_lzc/en_lzc_parse.v
rtl/en_lzc/en_lzc_enc.v
rtl/en_lzc/en_lzc_out.v
rtl/en_lzc/en_lzc.v
