+incdir+rtl/include
rtl/common/en_pipe.v
rtl/en_hfc/en_hfc_class.v
rtl/en_hfc/en_hfc_hist.v
rtl/en_hfc/en_hfc_build_code.v
rtl/en_hfc/en_hfc_build.v
rtl/en_hfc/en_hfc_code.v

