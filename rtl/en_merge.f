+incdir+rtl/include
rtl/common/en_fifo.v
rtl/en_merge/en_merge.v
