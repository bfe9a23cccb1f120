+incdir+rtl/include
-f dv/macros.f
rtl/common/en_ram_1r1w.v
rtl/common/en_fifo.v
rtl/common/en_pipe.v
rtl/common/en_crc32c_fold.v
rtl/common/en_crc32c_adv.v
rtl/common/en_crc32c_32p.v
rtl/en_get/en_get_ctl_slot.v
rtl/en_get/en_get_ctl_rec.v
rtl/en_get/en_get_ctl_fin.v
rtl/en_get/en_get_ctl_cpl.v
rtl/en_get/en_get_ctl_ver.v
rtl/en_get/en_get_ctl_pha.v
rtl/en_get/en_get_ctl_phb.v
rtl/en_get/en_get_plan.v
rtl/en_get/en_get_ctl.v
dv/checkers/en_ram_1r1w_chk.sv
dv/checkers/en_fifo_chk.sv
dv/checkers/en_get_ctl_chk.sv
dv/checkers/en_get_plan_chk.sv
dv/unit/common/tb_expect_pkg.sv
dv/unit/en_get/en_get_ctl_tb.sv
