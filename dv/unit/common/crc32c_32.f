+incdir+rtl/include
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_32.v
rtl/common/en_crc32c_32p.v
dv/checkers/en_crc32c_32p_chk.sv
dv/unit/common/tb_expect_pkg.sv
dv/unit/common/tb_en_crc32c_32.sv
