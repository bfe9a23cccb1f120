+incdir+rtl/include
-f rtl/common.f
rtl/en_hfc/en_hfc_class.v
rtl/en_hfc/en_hfc_hist.v
rtl/en_hfc/en_hfc_build_code.v
rtl/en_hfc/en_hfc_build.v
rtl/en_hfc/en_hfc_code.v

rtl/en_hfc/en_hfc_enc.v
rtl/en_hfc/en_hfc_drain.v
rtl/en_hfc/en_hfc.v
