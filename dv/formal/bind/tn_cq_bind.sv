// Completion checker inside tn_cq
bind tn_cq tn_cpl_once_chk #(
    .REQ_DEPTH(8)
) u_cpl_once_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clr_i           (clr_i),
    .cpl_valid_i     (cpl_valid_i),
    .cpl_ready_i     (cpl_ready_o),
    .cpl_i           (cpl_i),
    .cinfo_valid_i   (cinfo_valid_i),
    .cinfo_i         (cinfo_i),
    .cqp_rsp_valid_i (cqp_rsp_valid_i),
    .cqp_rsp_i       (cqp_rsp_i),
    .hwr_valid_i     (hwr_valid_o),
    .hwr_ready_i     (hwr_ready_i),
    .hwr_i           (hwr_o),
    .hwrb_valid_i    (hwrb_valid_o),
    .hwrb_ready_i    (hwrb_ready_i),
    .hwrb_i          (hwrb_o),
    .tag_free_valid_i(tag_free_valid_o),
    .tag_free_ready_i(tag_free_ready_i),
    .tag_free_i      (tag_free_o),
    .irq_valid_i     (irq_valid_o),
    .irq_ready_i     (irq_ready_i),
    .irq_i           (irq_o)
);
