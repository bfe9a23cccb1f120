+incdir+rtl/include
rtl/common/en_pipe.v
dv/checkers/en_pipe_chk.sv
dv/unit/common/pipe_harness.sv
dv/unit/common/tb_en_pipe.sv
