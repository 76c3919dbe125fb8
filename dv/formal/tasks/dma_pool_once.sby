[options]
mode bmc
depth 15
timeout 900

[engines]
abc bmc3

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/dma/dma.f formal/env/tn_fv_hold.sv formal/env/tn_fv_reset.sv formal/checkers/tn_pool_chk.sv formal/env/tn_dma_pool_fv.sv --top tn_dma_pool_fv
prep -top tn_dma_pool_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
