+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_rst_sync.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_8.v
rtl/common/en_crc32c_32.v
rtl/common/en_crc32c_32p.v
rtl/common/en_gf_mul.v
rtl/common/en_arb_rr.v
rtl/common/en_onehot_mux.v
rtl/common/en_arb_wrr.v
rtl/common/en_pack.v
rtl/common/en_realign.v
rtl/en_host/en_host_regs.v
rtl/en_host/en_host_ctx.v
rtl/en_host/en_host_fetch.v
rtl/en_host/en_host_cpl.v
rtl/en_host/en_host.v
rtl/en_dma/en_dma_split.v
rtl/en_dma/en_dma_tagq.v
rtl/en_dma/en_dma_rd_issue.v
rtl/en_dma/en_dma_rd_buf.v
rtl/en_dma/en_dma_rd_pack.v
rtl/en_dma/en_dma_sgl.v
rtl/en_dma/en_dma_wr.v
rtl/en_dma/en_dma_job.v
rtl/en_dma/en_dma.v
rtl/en_tier/en_tier_adm.v
rtl/en_tier/en_tier_refill.v
rtl/en_tier/en_tier_pool_regs.v
rtl/en_tier/en_tier_pool.v
rtl/en_tier/en_tier.v
rtl/en_split/en_split.v
rtl/en_lzc/en_lzc_table.v
rtl/en_lzc/en_lzc_hist.v
rtl/en_lzc/en_lzc_parse.v
rtl/en_lzc/en_lzc_enc.v
rtl/en_lzc/en_lzc_out.v
rtl/en_lzc/en_lzc.v
rtl/en_merge/en_merge.v
rtl/en_hfc/en_hfc_class.v
rtl/en_hfc/en_hfc_hist.v
rtl/en_hfc/en_hfc_build_code.v
rtl/en_hfc/en_hfc_build.v
rtl/en_hfc/en_hfc_code.v
rtl/en_hfc/en_hfc_enc.v
rtl/en_hfc/en_hfc_drain.v
rtl/en_hfc/en_hfc.v
rtl/en_stripe/en_stripe_wr.v
rtl/en_stripe/en_stripe.v
rtl/en_rs/en_rs_ginv.v
rtl/en_rs/en_rs_inv.v
rtl/en_rs/en_rs_cache.v
rtl/en_rs/en_rs_regs.v
rtl/en_rs/en_rs_dec.v
rtl/en_rs/en_rs_drain.v
rtl/en_rs/en_rs.v
rtl/en_lzd/en_lzd_in.v
rtl/en_lzd/en_lzd_parse.v
rtl/en_lzd/en_lzd_lit.v
rtl/en_lzd/en_lzd_plan.v
rtl/en_lzd/en_lzd_sel.v
rtl/en_lzd/en_lzd_hist.v
rtl/en_lzd/en_lzd.v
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
rtl/top/en_top.v
