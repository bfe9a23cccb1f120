+incdir+rtl/include
rtl/en_hfd/en_hfd_table_class.v
rtl/en_hfd/en_hfd_table.v
rtl/en_hfd/en_hfd_sym.v
rtl/en_hfd/en_hfd_dec.v

-f rtl/common.f
