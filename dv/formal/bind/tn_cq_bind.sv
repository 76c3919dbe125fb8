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

// Stages against the completion checker's model
bind tn_cq tn_cq_state_chk #(
    .REQ_DEPTH(8)
) u_cq_state_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clr_i          (clr_i),
    .model_i        (u_cpl_once_chk.tag_q),
    .orphan_i       (u_cpl_once_chk.orphan_q),
    .req_count_i    (u_cpl_once_chk.req_cnt_q),
    .cinfo_valid_i  (cinfo_valid_i),
    .cinfo_i        (cinfo_i),
    .s1_valid_i     (s1_valid_q),
    .s1_drain_i     (s1_drain_q),
    .s1_tag_i       (s1_tag_q),
    .info_rdata_i   (info_rdata),
    .info_mem_i     (u_info.g_flop.mem_q),
    .s2_valid_i     (s2_valid_q),
    .s2_i           (s2_q),
    .attempt_mem_i  (u_attempt.mem_q),
    .attempt_rptr_i (u_attempt.rptr_q),
    .attempt_count_i(u_attempt.count_q),
    .out_valid_i    (out_valid_q),
    .out_req_done_i (out_req_done_q),
    .out_cqe_i      (out_cqe_q),
    .out_release_i  (out_release_q),
    .release_mem_i  (u_release.mem_q),
    .release_rptr_i (u_release.rptr_q),
    .release_count_i(u_release.count_q),
    .free_done_i    (free_done_q)
);
