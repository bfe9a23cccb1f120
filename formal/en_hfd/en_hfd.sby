[tasks]
decode
fault
reject
pass

[options]
# every task runs one cycle past the last word of its case in its fastest run (cover c_case_end),
# in seconds of one core: decode depth 25 (case end at cycle 24, 55 s), fault 28 (27, 76 s),
# reject 33 (32, 342 s with plain bmc3), pass 23 (22, 61 s)
mode bmc
decode: depth 25
fault: depth 28
reject: depth 33
pass: depth 23

[engines]
decode: abc bmc3
fault: abc bmc3
# reject: the same resynthesis as the coded task of en_hfc cuts a quarter of its CPU
reject: abc &get; &scorr; &synch2; &put; bmc3
pass: abc bmc3

[script]
decode: read_slang -DFORMAL -I. -G TWO=2'b01 -G KIND=8'h02 -G SLEN=24'h041042 -G CTRL=32'h00009910 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
fault: read_slang -DFORMAL -I. -G TWO=2'b01 -G KIND=8'h0A -G SLEN=24'h041082 -G CTRL=32'h00003223 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
reject: read_slang -DFORMAL -I. -G TWO=2'b01 -G CUT=2'b10 -G KIND=8'h2E -G SLEN=24'h043042 -G CTRL=32'h00500041 -G REST=12'd2 -G CUTPOS=14'd1280 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
pass: read_slang -DFORMAL -I. -G DEC=2'b10 -G TWO=2'b01 -G KIND=8'h26 -G SLEN=24'h041042 -G CTRL=32'h00700060 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
prep -top en_hfd_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/en_defs.vh
../en_hfc/en_ram_sp_model.sv
../../rtl/common/en_fifo.v
../../rtl/common/en_pipe.v
../../rtl/common/en_pack.v
en_hfd_models.sv
../../rtl/en_hfd/en_hfd_frame.v
../../rtl/en_hfd/en_hfd.v
en_hfd_formal.sv
