// CQ room checker inside tn_qtab
bind tn_qtab tn_cq_room_chk u_cq_room_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clr_i          (clr_i),
    .rdy_i          (rdy_i),
    .adm_load_i     (adm_load_i),
    .aqa_i          (aqa_i),
    .acq_i          (acq_i),
    .adm_load_done_i(adm_load_done_o),
    .db_valid_i     (db_valid_i),
    .db_ready_i     (db_ready_o),
    .db_i           (db_i),
    .qop_valid_i    (qop_valid_i),
    .qop_ready_i    (qop_ready_o),
    .qop_i          (qop_i),
    .qop_rsp_valid_i(qop_rsp_valid_o),
    .qop_rsp_i      (qop_rsp_o),
    .cqp_valid_i    (cqp_valid_i),
    .cqp_ready_i    (cqp_ready_o),
    .cqp_i          (cqp_i),
    .cqp_rsp_valid_i(cqp_rsp_valid_o),
    .cqp_rsp_i      (cqp_rsp_o),
    .rb_valid_i     (rb_valid_i),
    .rb_ready_i     (rb_ready_o),
    .rb_req_i       (rb_req_i),
    .rb_rsp_valid_i (rb_rsp_valid_o)
);

// Reserve answer bound inside tn_qtab
bind tn_qtab tn_rsv_bound_chk u_rsv_bound_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clr_i          (clr_i),
    .rsv_valid_i    (rsv_valid_i),
    .rsv_ready_i    (rsv_ready_o),
    .rsv_rsp_valid_i(rsv_rsp_valid_o)
);
