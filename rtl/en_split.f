+incdir+rtl/include
rtl/common/en_fifo.v
rtl/en_split/en_split.v
