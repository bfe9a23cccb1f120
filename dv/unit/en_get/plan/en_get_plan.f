+incdir+rtl/include
rtl/en_get/en_get_plan.v
dv/checkers/en_get_plan_chk.sv
dv/unit/en_get/plan/tb_en_get_plan.sv
