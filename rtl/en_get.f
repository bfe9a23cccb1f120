+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_8.v
rtl/common/en_crc32c_32.v
rtl/common/en_crc32c_32p.v
rtl/common/en_gf_mul.v
rtl/common/en_arb_rr.v
rtl/common/en_pack.v
rtl/common/en_realign.v
rtl/en_get/en_get_ctl_slot.v
rtl/en_get/en_get_ctl_rec.v
rtl/en_get/en_get_ctl_fin.v
rtl/en_get/en_get_ctl_cpl.v
rtl/en_get/en_get_ctl_ver.v
rtl/en_get/en_get_ctl_pha.v
rtl/en_get/en_get_ctl_phb.v
rtl/en_get/en_get_plan.v
rtl/en_get/en_get_ctl.v
rtl/en_get/en_get_out_buf.v
rtl/en_get/en_get_out_parse.v
rtl/en_get/en_get_out_order.v
rtl/en_get/en_get_out_wr.v
rtl/en_get/en_get_out.v
rtl/en_hfd/en_hfd_table_class.v
rtl/en_hfd/en_hfd_table.v
rtl/en_hfd/en_hfd_sym.v
rtl/en_hfd/en_hfd_dec.v
rtl/en_hfd/en_hfd_frame.v
rtl/en_hfd/en_hfd_desc.v
rtl/en_hfd/en_hfd_read.v
rtl/en_hfd/en_hfd_rebuild.v
rtl/en_hfd/en_hfd.v
rtl/en_get/en_get_arc.v
rtl/en_get/en_get.v
