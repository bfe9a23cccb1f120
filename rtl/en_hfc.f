+incdir+rtl/include
-f rtl/common.f

rtl/en_hfc/en_hfc_enc.v
rtl/en_hfc/en_hfc_drain.v
rtl/en_hfc/en_hfc.v
