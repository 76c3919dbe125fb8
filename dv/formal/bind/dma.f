../checkers/tn_c2h_done_chk.sv
../checkers/tn_pool_chk.sv
tn_dma_bind.sv
