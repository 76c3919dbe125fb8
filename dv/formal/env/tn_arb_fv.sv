// Proof harness for tn_arb: pending and waiting vectors, grant ready and credit returns
module tn_arb_fv
  import tn_pkg::*;
#(
    parameter int unsigned RSV_WAIT = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clr_i,
    input arb_cfg_t             arb_cfg_i,
    input logic     [NUM_Q-1:0] sq_pending_i,
    input logic     [NUM_Q-1:0] sq_waiting_i,
    input prio_e    [NUM_Q-1:0] sq_prio_i,
    input logic                 grant_ready_i,
    input logic                 refund_valid_i,
    input grant_t               refund_i,

    // SQ events of the hold proof
    input logic [NUM_Q-1:0] ring_i,
    input logic [NUM_Q-1:0] reply_i,
    input logic [NUM_Q-1:0] keep_i
);

  localparam int unsigned QIDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned AGE_W = $clog2(RSV_WAIT + 1);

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

  logic [NUM_Q-1:0] sq_pending, sq_waiting;

`ifdef TN_FV_HOLD
  // SQs as tn_qtab keeps them
  // A doorbell gives an idle SQ entries, the handshake sets its granted bit,
  // and the reply clears it and leaves the SQ with entries or without. An
  // SQ leaves the vectors only through its reply, and fetch and the tag
  // pools stay enabled.
  logic [NUM_Q-1:0] holds_q, granted_q;
  logic [NUM_Q-1:0][AGE_W-1:0] age_q;
  logic taken;
  logic [QIDX_W-1:0] taken_qid;

  assign taken = grant_valid && grant_ready_i && (32'(grant.qid) < NUM_Q);
  assign taken_qid = grant.qid[QIDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q   <= '0;
      granted_q <= '0;
      age_q     <= '0;
    end else if (clr_i) begin
      holds_q   <= '0;
      granted_q <= '0;
      age_q     <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        if (taken && taken_qid == QIDX_W'(q)) begin
          granted_q[q] <= 1'b1;
          age_q[q] <= AGE_W'(1);
        end else if (granted_q[q] && reply_i[q]) begin
          granted_q[q] <= 1'b0;
          holds_q[q] <= keep_i[q];
          age_q[q] <= '0;
        end else if (granted_q[q]) begin
          age_q[q] <= age_q[q] + 1'b1;
        end else if (ring_i[q]) begin
          holds_q[q] <= 1'b1;
        end
      end
    end
  end

  assign sq_pending = holds_q & ~granted_q;
  assign sq_waiting = holds_q & granted_q;

  // Every reply within RSV_WAIT cycles of the handshake
  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (rst_ni && granted_q[q] && age_q[q] == AGE_W'(RSV_WAIT)) begin
        assume (reply_i[q]);
      end
    end
  end

  tn_arb_hold_chk #(
      .RSV_WAIT(RSV_WAIT)
  ) u_hold_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .sq_pending_i (sq_pending),
      .sq_waiting_i (sq_waiting),
      .grant_valid_i(grant_valid),
      .grant_ready_i(grant_ready_i),
      .grant_i      (grant)
  );
`else
  assign sq_pending = sq_pending_i;
  assign sq_waiting = sq_waiting_i;
`endif

  tn_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .busy_o        (busy),
      .arb_cfg_i     (arb_cfg_i),
      .sq_pending_i  (sq_pending),
      .sq_waiting_i  (sq_waiting),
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
      .sq_pending_i (sq_pending),
      .sq_waiting_i (sq_waiting),
      .sq_prio_i    (sq_prio_i),
      .grant_valid_i(grant_valid),
      .grant_ready_i(grant_ready_i),
      .grant_i      (grant)
  );

endmodule
