+incdir+rtl/include
-f rtl/en_top.f
-f dv/macros.f
dv/checkers/en_arb_rr_chk.sv
dv/checkers/en_arb_wrr_chk.sv
dv/checkers/en_crc32c_32p_chk.sv
dv/checkers/en_dma_chk.sv
dv/checkers/en_dma_rd_buf_chk.sv
dv/checkers/en_dma_tagq_chk.sv
dv/checkers/en_fifo_chk.sv
dv/checkers/en_get_arc_chk.sv
dv/checkers/en_get_ctl_chk.sv
dv/checkers/en_get_out_chk.sv
dv/checkers/en_get_plan_chk.sv
dv/checkers/en_hfc_chk.sv
dv/checkers/en_hfc_code_chk.sv
dv/checkers/en_hfc_drain_chk.sv
dv/checkers/en_hfc_enc_chk.sv
dv/checkers/en_hfd_chk.sv
dv/checkers/en_hfd_dec_chk.sv
dv/checkers/en_hfd_rebuild_chk.sv
dv/checkers/en_host_chk.sv
dv/checkers/en_host_cpl_chk.sv
dv/checkers/en_host_ctx_chk.sv
dv/checkers/en_host_fetch_chk.sv
dv/checkers/en_lzc_chk.sv
dv/checkers/en_lzd_chk.sv
dv/checkers/en_merge_chk.sv
dv/checkers/en_onehot_mux_chk.sv
dv/checkers/en_pack_chk.sv
dv/checkers/en_pipe_chk.sv
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_ram_sp_chk.sv
dv/checkers/en_realign_chk.sv
dv/checkers/en_rs_chk.sv
dv/checkers/en_rst_sync_chk.sv
dv/checkers/en_split_chk.sv
dv/checkers/en_stripe_chk.sv
dv/checkers/en_stripe_wr_chk.sv
dv/checkers/en_tier_chk.sv
dv/checkers/en_tier_pool_chk.sv
dv/checkers/en_tier_refill_chk.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_perf.sv
dv/tb/tb_top.sv
