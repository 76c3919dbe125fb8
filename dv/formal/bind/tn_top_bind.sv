// Checkers on the channels between units
bind tn_top tn_tag_life_chk u_tag_life_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .clr_i           (ctl_clr),
    .sqe_valid_i     (sqe_valid),
    .sqe_ready_i     (sqe_ready),
    .sqe_i           (sqe),
    .cinfo_valid_i   (cinfo_valid),
    .cinfo_i         (cinfo),
    .cpl_valid_i     (cpl_valid),
    .cpl_ready_i     (cpl_ready),
    .cpl_i           (cpl),
    .tag_free_valid_i(tag_free_valid),
    .tag_free_ready_i(tag_free_ready),
    .tag_free_i      (tag_free)
);

// Admin CQ slots against the host's head doorbells
bind tn_top tn_cq_slot_chk u_cq_slot_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .clr_i      (ctl_clr),
    .adm_load_i (adm_load),
    .aqa_i      (aqa),
    .acq_i      (acq),
    .db_valid_i (db_valid),
    .db_ready_i (db_ready),
    .db_i       (db),
    .hwr_valid_i(cq_wr_valid),
    .hwr_ready_i(cq_wr_ready),
    .hwr_i      (cq_wr),
    // Slot states feed only the proof environment
    /* verilator lint_off PINCONNECTEMPTY */
    .held_o     (),
    .head_o     (),
    .tracked_o  ()
    /* verilator lint_on PINCONNECTEMPTY */
);

// SQ head rule across tn_sqf, tn_qtab and tn_cq
bind tn_top tn_sqhd_chk u_sqhd_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .clr_i         (ctl_clr),
    .row_read_i    (u_sqf.row_read),
    .row_fidx_i    (u_sqf.ready_fidx),
    .cinfo_valid_i (cinfo_valid),
    .cinfo_tag_i   (cinfo.tag),
    .free_i        (u_sqf.free),
    .done_load_i   (u_sqf.done_load),
    .done_fidx_i   (u_sqf.done_fidx),
    .fdone_valid_i (fdone_valid),
    .fdone_ready_i (fdone_ready),
    .arrived_i     (u_sqf.arrived_q),
    .older_i       (u_sqf.older_q),
    .cpl_take_i    (cpl_valid && cpl_ready && cpl_en),
    .cpl_tag_i     (cpl.tag),
    .sqh_read_i    (u_cq.load_read),
    .sqh_read_tag_i(u_cq.s2_q.tag)
);

// Abort slots of tn_ctl against the hits and cancel-one of tn_cmd
bind tn_top tn_abort_chk u_abort_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .clr_i         (ctl_clr),
    .sqe_valid_i   (sqe_valid),
    .sqe_ready_i   (sqe_ready),
    .sqe_i         (sqe),
    .cpl_valid_i   (cpl_valid),
    .cpl_ready_i   (cpl_ready),
    .cpl_i         (cpl),
    .slots_i       (abort_slots),
    .hit_valid_i   (abort_hit_valid),
    .hit_i         (abort_hit),
    .prp_valid_i   (prp_valid),
    .prp_ready_i   (prp_ready),
    .prp_i         (prp),
    .dmac_valid_i  (dmac_valid),
    .dmac_ready_i  (dmac_ready),
    .dmac_i        (dmac),
    .desc_valid_i  (be_desc_valid_o),
    .desc_i        (be_desc_o),
    .cancel_valid_i(cancel_one_valid),
    .cancel_ready_i(cancel_one_ready),
    .cancel_i      (cancel_one)
);
