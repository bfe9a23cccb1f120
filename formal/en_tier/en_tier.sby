[tasks]
prove
cons
cover

[options]
prove: mode prove
prove: depth 6
cons: mode prove
cons: depth 4
cover: mode cover
cover: depth 44
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cons: smtbmc bitwuzla
cover: smtbmc --nomem bitwuzla

[script]
~cons: read_slang -DFORMAL -I. en_defs.vh en_fifo.v en_ram_1r1w.v en_tier_refill.v en_tier_pool_regs.v en_tier_pool.v en_tier_formal.sv --top en_tier_formal
cons: read_slang -DFORMAL -DCONS -I. en_defs.vh en_fifo.v en_ram_1r1w.v en_tier_refill.v en_tier_pool_regs.v en_tier_pool.v en_tier_formal.sv --top en_tier_formal
prep -top en_tier_formal

[files]
../../rtl/include/en_defs.vh
../../rtl/common/en_fifo.v
../../rtl/common/en_ram_1r1w.v
../../rtl/en_tier/en_tier_refill.v
../../rtl/en_tier/en_tier_pool_regs.v
../../rtl/en_tier/en_tier_pool.v
../../formal/en_tier/en_tier_formal.sv
