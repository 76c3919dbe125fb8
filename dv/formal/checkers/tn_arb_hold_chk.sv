// The arbiter idles with an SQ pending only while an SQ waits for its reply
module tn_arb_hold_chk
  import tn_pkg::*;
#(
    parameter int unsigned RSV_WAIT  = 8,
    parameter int unsigned STALL_MAX = RSV_WAIT + 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clr_i,
    input logic [NUM_Q-1:0] sq_pending_i,
    input logic [NUM_Q-1:0] sq_waiting_i,
    input logic             grant_valid_i,
    input logic             grant_ready_i,
    input grant_t           grant_i
);

  localparam int unsigned QIDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned AGE_W = $clog2(RSV_WAIT + 1);
  localparam int unsigned STALL_W = $clog2(STALL_MAX + 2);

  // Previous cycle
  logic [NUM_Q-1:0] pending_q;
  logic [NUM_Q-1:0] taken_q;
  logic valid_q, waiting_q, clr_q, started_q;

  logic [NUM_Q-1:0] taken_vec;
  logic taken;

  always_comb begin
    taken_vec = '0;
    taken = grant_valid_i && grant_ready_i && (32'(grant_i.qid) < NUM_Q);
    if (taken) begin
      taken_vec[grant_i.qid[QIDX_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      taken_q   <= '0;
      valid_q   <= 1'b0;
      waiting_q <= 1'b0;
      clr_q     <= 1'b0;
      started_q <= 1'b0;
    end else begin
      pending_q <= sq_pending_i;
      taken_q   <= taken_vec;
      valid_q   <= grant_valid_i;
      waiting_q <= |sq_waiting_i;
      clr_q     <= clr_i;
      started_q <= 1'b1;
    end
  end

  // An SQ that leaves the pending vector without its grant being taken (fetch
  // stop, an empty tag pool, a deletion) can take a pick with it, so that
  // cycle starts the count again
  logic left_alone;
  assign left_alone = (pending_q & ~sq_pending_i & ~taken_q) != '0;

  // Work conserving while nothing waits
  // With no SQ waiting in the cycle before and the same SQs pending in both
  // cycles, the class register holds a class with a pending SQ, so a grant
  // with no grant shown must show in the next cycle.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= started_q && !clr_q && !clr_i && !waiting_q && (sq_pending_i == pending_q)
          && (sq_pending_i != '0) && !grant_valid_i;
    end
  end

  logic conserving;
  assign conserving = !settled_q || grant_valid_i || ((pending_q & ~sq_pending_i) != '0);

  // Bounded stall
  // A waiting SQ counts as overdue once it has waited RSV_WAIT cycles, and
  // an overdue SQ excuses the stall.
  logic [NUM_Q-1:0][AGE_W-1:0] age_q;
  logic overdue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        if (clr_i || !sq_waiting_i[q]) begin
          age_q[q] <= '0;
        end else if (age_q[q] != AGE_W'(RSV_WAIT)) begin
          age_q[q] <= age_q[q] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    overdue = 1'b0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      overdue = overdue || (sq_waiting_i[q] && age_q[q] == AGE_W'(RSV_WAIT));
    end
  end

  logic [STALL_W-1:0] stall_q;
  logic stalled;

  assign stalled = (sq_pending_i != '0) && !grant_valid_i && !left_alone && !overdue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (clr_i || !stalled) begin
      stall_q <= '0;
    end else if (stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  logic bounded;
  assign bounded = stall_q < STALL_W'(STALL_MAX);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      ArbConserving : assert (conserving);
      ArbStallBound : assert (bounded);
      CoverLongStall : cover (stall_q == STALL_W'(STALL_MAX - 1) && grant_valid_i);
      CoverStallAfterReply : cover (stall_q == STALL_W'(RSV_WAIT) && !(|sq_waiting_i)
          && grant_valid_i);
    end
  end
`else
  ArbConserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) conserving);
  ArbStallBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) bounded);
`endif

endmodule
