[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL en_dma_tagq.v en_dma_formal.sv --top en_dma_formal
prep -top en_dma_formal
memory_map
opt -fast

[files]
../../rtl/en_dma/en_dma_tagq.v
en_dma_formal.sv
