// Completion after host writes, inside tn_cmd
bind tn_cmd tn_data_cpl_chk u_data_cpl_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clr_i       (clr_i),
    .dmac_valid_i(dmac_valid_o),
    .dmac_ready_i(dmac_ready_i),
    .dmac_i      (dmac_o),
    .dgo_valid_i (dgo_valid_o),
    .dgo_ready_i (dgo_ready_i),
    .dgo_i       (dgo_o),
    .devt_valid_i(devt_valid_i),
    .devt_ready_i(devt_ready_o),
    .devt_i      (devt_i),
    .cpl_valid_i (cpl_valid_o),
    .cpl_ready_i (cpl_ready_i),
    .cpl_i       (cpl_o)
);
