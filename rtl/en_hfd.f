+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_32.v
rtl/common/en_arb_rr.v
rtl/common/en_pack.v
rtl/en_hfd/en_hfd_table_class.v
rtl/en_hfd/en_hfd_table.v
rtl/en_hfd/en_hfd_sym.v
rtl/en_hfd/en_hfd_dec.v
rtl/en_hfd/en_hfd_frame.v
rtl/en_hfd/en_hfd_desc.v
rtl/en_hfd/en_hfd_read.v
rtl/en_hfd/en_hfd_rebuild.v
rtl/en_hfd/en_hfd.v
