+incdir+rtl/include
-f rtl/common.f

rtl/en_hfd/en_hfd_frame.v
rtl/en_hfd/en_hfd_desc.v
rtl/en_hfd/en_hfd_read.v
rtl/en_hfd/en_hfd_rebuild.v
rtl/en_hfd/en_hfd.v
