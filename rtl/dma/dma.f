tn_dma_h2c_wr.sv
tn_dma_h2c.sv
tn_dma_c2h.sv
tn_dma_pool.sv
tn_dma.sv
