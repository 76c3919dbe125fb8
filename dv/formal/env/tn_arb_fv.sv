// Proof harness for tn_arb: free pending and waiting vectors, grant ready and credit returns
module tn_arb_fv
  import tn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clr_i,
    input arb_cfg_t             arb_cfg_i,
    input logic     [NUM_Q-1:0] sq_pending_i,
    input logic     [NUM_Q-1:0] sq_waiting_i,
    input prio_e    [NUM_Q-1:0] sq_prio_i,
    input logic                 grant_ready_i,
    input logic                 refund_valid_i,
    input grant_t               refund_i
);

  logic   busy;
  logic   grant_valid;
  grant_t grant;

  // Settings and priorities hold still, as Set Features and queue creation
  // change them only between rounds of the proof
  tn_fv_const #($bits(
      arb_cfg_t
  ) + 2 * NUM_Q) u_const_cfg (
      .clk_i  (clk_i),
      .value_i({arb_cfg_i, sq_prio_i})
  );

  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  tn_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .busy_o        (busy),
      .arb_cfg_i     (arb_cfg_i),
      .sq_pending_i  (sq_pending_i),
      .sq_waiting_i  (sq_waiting_i),
      .sq_prio_i     (sq_prio_i),
      .grant_valid_o (grant_valid),
      .grant_ready_i (grant_ready_i),
      .grant_o       (grant),
      .refund_valid_i(refund_valid_i),
      .refund_i      (refund_i)
  );

  tn_arb_turn_chk u_turn_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .arb_cfg_i    (arb_cfg_i),
      .sq_pending_i (sq_pending_i),
      .sq_waiting_i (sq_waiting_i),
      .sq_prio_i    (sq_prio_i),
      .grant_valid_i(grant_valid),
      .grant_ready_i(grant_ready_i),
      .grant_i      (grant)
  );

endmodule
