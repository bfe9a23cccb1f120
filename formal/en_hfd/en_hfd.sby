[tasks]
decode
reject
pass

[options]
# the depths keep each task inside 180 s of one core, and end before the last word of each case
# (over 26, 26 and 21 cycles)
mode bmc
decode: depth 24
reject: depth 24
pass: depth 16

[engines]
abc bmc3

[script]
decode: read_slang -DFORMAL -I. -G KIND=8'hA2 -G SLEN=24'h0C614C -G CTRL=32'h32239910 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
reject: read_slang -DFORMAL -I. -G TWO=2'b01 -G CUT=2'b10 -G KIND=8'h2E -G SLEN=24'h054049 -G CTRL=32'h00500041 -G REST=12'd10 -G CUTPOS=14'd1920 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
pass: read_slang -DFORMAL -I. -G DEC=2'b10 -G TWO=2'b01 -G KIND=8'h26 -G SLEN=24'h041A0A -G CTRL=32'h00700060 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_pack.v en_hfd_models.sv en_hfd_frame.v en_hfd.v en_hfd_formal.sv --top en_hfd_formal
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
