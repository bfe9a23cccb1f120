+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_fifo.v
rtl/en_lzd/en_lzd_in.v
rtl/en_lzd/en_lzd_parse.v
rtl/en_lzd/en_lzd_lit.v
rtl/en_lzd/en_lzd_plan.v
rtl/en_lzd/en_lzd_sel.v
rtl/en_lzd/en_lzd_hist.v
rtl/en_lzd/en_lzd.v
