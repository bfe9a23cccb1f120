+incdir+rtl/include
rtl/common/en_ram_sp.v
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_32.v
rtl/en_hfc/en_hfc_class.v
rtl/en_hfc/en_hfc_hist.v
rtl/en_hfc/en_hfc_build_code.v
rtl/en_hfc/en_hfc_build.v
rtl/en_hfc/en_hfc_code.v
rtl/en_hfc/en_hfc_enc.v
rtl/en_hfc/en_hfc_drain.v
rtl/en_hfc/en_hfc.v
