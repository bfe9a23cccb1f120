[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. en_defs.vh en_fifo.v en_merge.v en_merge_formal.sv --top en_merge_formal
prep -top en_merge_formal
# fifo arrays as registers, the solver is far slower on arrays
memory_map $paramod*en_fifo*

[files]
../../rtl/include/en_defs.vh
../../rtl/common/en_fifo.v
../../rtl/en_merge/en_merge.v
en_merge_formal.sv
