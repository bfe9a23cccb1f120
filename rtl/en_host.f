rtl/common/en_fifo.v
rtl/common/en_arb_rr.v
rtl/en_host/en_host_regs.v
rtl/en_host/en_host_fetch.v
rtl/en_host/en_host_cpl.v
rtl/en_host/en_host.v
