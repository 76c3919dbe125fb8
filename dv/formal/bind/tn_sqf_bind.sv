// Tag ownership checker inside tn_sqf
bind tn_sqf tn_tag_own_chk u_tag_own_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clr_i           (clr_i),
    .sqe_valid_i     (sqe_valid_o),
    .sqe_ready_i     (sqe_ready_i),
    .sqe_i           (sqe_o),
    .cinfo_valid_i   (cinfo_valid_o),
    .cinfo_i         (cinfo_o),
    .tag_free_valid_i(tag_free_valid_i),
    .tag_free_ready_i(tag_free_ready_o),
    .tag_free_i      (tag_free_i),
    // Tag states feed only the proof environment
    /* verilator lint_off PINCONNECTEMPTY */
    .tag_out_o       ()
    /* verilator lint_on PINCONNECTEMPTY */
);
