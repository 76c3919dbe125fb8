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

// Piece pool entries freed exactly once, inside the pool
bind tn_dma_pool tn_pool_chk #(
    .POOL_DEPTH(POOL_DEPTH)
) u_pool_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr_i),
    .alloc_i     (alloc),
    .alloc_idx_i (alloc_idx),
    .alloc_slot_i(in_slot_i),
    .free_i      (freed),
    .free_idx_i  (freed_idx),
    .walk_slot_i (walk_slot_q),
    .move_end_i  (piece_valid_o && piece_ready_i && !piece_more_o),
    .move_slot_i (piece_slot_o),
    .drop_end_i  (drop_valid_o && drop_ready_i),
    .drop_slot_i (drop_slot_o),
    .free_count_i(free_count)
);
