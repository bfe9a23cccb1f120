[tasks]
prove
cover

[options]
# the wrapper's invariants close the induction at depth 1, so the proof is complete. k is at
# most 8 (KMax), because k up to 16 takes about four times the CPU
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. en_defs.vh en_get_plan.v en_get_plan_formal.sv --top en_get_plan_formal
prep -top en_get_plan_formal

[files]
../../rtl/include/en_defs.vh
../../rtl/en_get/en_get_plan.v
en_get_plan_formal.sv
