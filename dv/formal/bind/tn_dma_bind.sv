// Move reported after its host writes, inside tn_dma
bind tn_dma tn_c2h_done_chk u_c2h_done_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr_i),
    .move_en_i   (move_en_i),
    .dmac_valid_i(dmac_valid_i),
    .dmac_ready_i(dmac_ready_o),
    .dmac_i      (dmac_i),
    .dgo_valid_i (dgo_valid_i),
    .dgo_ready_i (dgo_ready_o),
    .dgo_i       (dgo_i),
    .devt_valid_i(devt_valid_o),
    .devt_ready_i(devt_ready_i),
    .devt_i      (devt_o),
    .hwr_valid_i (hwr_valid_o),
    .hwr_ready_i (hwr_ready_i),
    .hwr_i       (hwr_o)
);
