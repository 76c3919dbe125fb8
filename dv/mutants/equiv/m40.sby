[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D TN_SMALL -F gold/lib/lib.f -F gold/dma/dma.f -v gate=gate/dma/tn_dma_pool.sv tn_dma_pool_miter.sv --top tn_dma_pool_equiv
prep -top tn_dma_pool_miter
async2sync
memory_map
opt -fast

[files]
gold ../gold
gate ../gate
tn_dma_pool_miter.sv
