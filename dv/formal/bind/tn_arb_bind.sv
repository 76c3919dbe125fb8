// Grant rules inside tn_arb
bind tn_arb tn_arb_turn_chk u_arb_turn_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clr_i        (clr_i),
    .arb_cfg_i    (arb_cfg_i),
    .sq_pending_i (sq_pending_i),
    .sq_waiting_i (sq_waiting_i),
    .sq_prio_i    (sq_prio_i),
    .grant_valid_i(grant_valid_o),
    .grant_ready_i(grant_ready_i),
    .grant_i      (grant_o)
);

// The reserve reply can sit behind doorbells at the top level, so the
// simulations allow a longer wait than the proof does
bind tn_arb tn_arb_hold_chk #(
    .RSV_WAIT(12)
) u_arb_hold_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clr_i        (clr_i),
    .sq_pending_i (sq_pending_i),
    .sq_waiting_i (sq_waiting_i),
    .grant_valid_i(grant_valid_o),
    .grant_ready_i(grant_ready_i),
    .grant_i      (grant_o)
);
