+incdir+rtl/include
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_8.v
dv/unit/common/tb_expect_pkg.sv
dv/unit/common/tb_en_crc32c_8.sv
