// Message after CQE checker inside tn_irq
bind tn_irq tn_msg_after_cqe_chk u_msg_after_cqe_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .irq_valid_i(irq_valid_i),
    .irq_ready_i(irq_ready_o),
    .hwr_valid_i(hwr_valid_o),
    .hwr_ready_i(hwr_ready_i)
);
