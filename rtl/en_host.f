+incdir+rtl/include
rtl/common/en_fifo.v
rtl/common/en_arb_rr.v
rtl/common/en_ram_1r1w.v
rtl/en_host/en_host_regs.v
rtl/en_host/en_host_ctx.v
rtl/en_host/en_host_fetch.v
rtl/en_host/en_host_cpl.v
rtl/en_host/en_host.v
