// SQ head rule across tn_sqf, tn_qtab and tn_cq
bind tn_top tn_sqhd_chk u_sqhd_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .clr_i         (ctl_clr),
    .beat_odd_i    (u_sqf.beat_accept && u_sqf.beat_odd),
    .beat_fidx_i   (u_sqf.beat_fidx),
    .cinfo_valid_i (cinfo_valid),
    .cinfo_tag_i   (cinfo.tag),
    .retire_i      (u_sqf.retire),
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
