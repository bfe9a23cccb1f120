[tasks]
coded
framing
abort
pass
silent

[options]
# depth and seconds of one core per task: framing 22 (86 s), abort 22 (114 s) and pass 12 (42 s)
# run one cycle past the last word of their case in its fastest run, at cycles 21, 21 and 11
# (cover c_case_end). coded stops at depth 33 (282 s with plain bmc3), inside its coded block,
# whose first word leaves at cycle 29, while the case ends at cycle 57, because every frame past 30
# cost 25 s or more with plain bmc3. silent is proved unbounded by pdr (47 s)
coded: mode bmc
coded: depth 33
framing: mode bmc
framing: depth 22
abort: mode bmc
abort: depth 22
pass: mode bmc
pass: depth 12
silent: mode prove

[engines]
# coded: scorr merges the signals it proves equal and synch2 rewrites the logic before bmc3,
# which halves the CPU of the same 33 frames
coded: abc &get; &scorr; &synch2; &put; bmc3
framing: abc bmc3
abort: abc bmc3
pass: abc bmc3
silent: abc pdr

[script]
coded: read_slang -DFORMAL -I. -G TWO=2'b01 -G KIND=8'h28 -G SLEN=24'h041041 -G CTRL=32'h0022112B en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
framing: read_slang -DFORMAL -I. -G TWO=2'b01 -G CUT=2'b10 -G KIND=8'h0C -G BAD=8'h08 -G SLEN=24'h046041 -G CTRL=32'h00000010 -G REST=12'd2 -G CUTPOS=14'd640 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
abort: read_slang -DFORMAL -I. -G MIG=2'b01 -G TWO=2'b00 -G CUT=2'b01 -G KIND=8'h21 -G SLEN=24'h044064 -G CTRL=32'h00330007 -G CUTPOS=14'd28 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
pass: read_slang -DFORMAL -I. -G STALL_MAX=8 -G MIG=2'b01 -G FMT=2'b00 -G CUT=2'b10 -G TWO=2'b01 -G SLEN=24'h044041 -G CUTPOS=14'd1280 en_defs.vh en_ram_sp_model.sv en_fifo.v en_pipe.v en_crc32c_fold.v en_crc32c_adv.v en_crc32c_32.v en_hfc_code_model.sv en_hfc_enc_model.sv en_hfc_drain.v en_hfc.v en_hfc_formal.sv --top en_hfc_formal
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
