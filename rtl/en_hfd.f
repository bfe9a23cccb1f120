+incdir+rtl/include
rtl/en_hfd/en_hfd_table_class.v
rtl/en_hfd/en_hfd_table.v
rtl/en_hfd/en_hfd_sym.v
rtl/en_hfd/en_hfd_dec.v

rtl/en_hfd/en_hfd_frame.v
rtl/en_hfd/en_hfd_desc.v
rtl/en_hfd/en_hfd_read.v
rtl/en_hfd/en_hfd_rebuild.v
rtl/en_hfd/en_hfd.v

-f rtl/common.f
