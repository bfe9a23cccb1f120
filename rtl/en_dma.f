+incdir+rtl/include
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_arb_rr.v
rtl/common/en_onehot_mux.v
rtl/common/en_ram_1r1w.v
rtl/common/en_ram_sp.v
rtl/en_dma/en_dma_split.v
rtl/en_dma/en_dma_tagq.v
rtl/en_dma/en_dma_rd_issue.v
rtl/en_dma/en_dma_rd_buf.v
rtl/en_dma/en_dma_rd_pack.v
rtl/en_dma/en_dma_sgl.v
rtl/en_dma/en_dma_wr.v
rtl/en_dma/en_dma_job.v
rtl/en_dma/en_dma.v
