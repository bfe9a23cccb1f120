[tasks]
coded
framing
abort
pass
silent

[options]
# the depths keep each task inside 180 s of one core; abort and pass reach the earliest end of
# their case (cycles 21 and 14), framing stops one cycle before it (21), coded stops before the
# first word of its coded block (cycle 30 at the earliest, case end at 59), and silent is proved
# unbounded by pdr
coded: mode bmc
coded: depth 22
framing: mode bmc
framing: depth 21
abort: mode bmc
abort: depth 22
pass: mode bmc
pass: depth 15
silent: mode prove

[engines]
coded: abc bmc3
framing: abc bmc3
abort: abc bmc3
pass: abc bmc3
silent: abc pdr

[script]
coded: read_slang -DFORMAL -I. -G TWO=2'b01 -G KIND=8'h28 -G SLEN=24'h043165 -G CTRL=32'h0022112B en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
framing: read_slang -DFORMAL -I. -G TWO=2'b01 -G CUT=2'b10 -G KIND=8'h0C -G BAD=8'h08 -G SLEN=24'h04604C -G CTRL=32'h00000010 -G REST=12'd30 -G CUTPOS=14'd640 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
abort: read_slang -DFORMAL -I. -G MIG=2'b01 -G TWO=2'b00 -G CUT=2'b01 -G KIND=8'h21 -G SLEN=24'h044064 -G CTRL=32'h00330007 -G CUTPOS=14'd28 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
pass: read_slang -DFORMAL -I. -G STALL_MAX=8 -G MIG=2'b01 -G FMT=2'b00 -G CUT=2'b10 -G TWO=2'b01 -G SLEN=24'h0547A8 -G CUTPOS=14'd2176 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
silent: read_slang -DFORMAL -I. -G MIG=2'b01 -G SILENT=2'b01 -G TWO=2'b00 -G SLEN=24'h04104A -G CTRL=32'h00030003 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
prep -top en_hfc_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/include/en_defs.vh
en_ram_sp_model.sv
../../rtl/common/en_fifo.v
../../rtl/common/en_pipe.v
../../rtl/common/en_crc32c_fold.v
../../rtl/common/en_crc32c_adv.v
../../rtl/common/en_crc32c_32.v
en_hfc_code_model.sv
en_hfc_enc_model.sv
../../rtl/en_hfc/en_hfc_drain.v
../../rtl/en_hfc/en_hfc.v
en_hfc_formal.sv
