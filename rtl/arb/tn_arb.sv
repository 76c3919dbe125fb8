// SQ arbiter
//
// We grant one SQ a cycle from the pending vector. In round robin every SQ
// takes its turn after the last one granted. In weighted round robin the
// admin SQ and then the urgent class go first, and the high, medium and low
// classes share what is left by weight credits. The class is chosen a cycle
// ahead from registered state so that the pick itself fits one cycle.
module tn_arb
  import tn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clr_i,
    output logic                 busy_o,
    input  arb_cfg_t             arb_cfg_i,
    input  logic     [NUM_Q-1:0] sq_pending_i,
    input  prio_e    [NUM_Q-1:0] sq_prio_i,
    output logic                 grant_valid_o,
    input  logic                 grant_ready_i,
    output grant_t               grant_o
);

  `include "tn_assert.svh"

  localparam int unsigned QIDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned CREDIT_W = 9;

  typedef enum logic [2:0] {
    CLASS_NONE   = 3'd0,
    CLASS_ADMIN  = 3'd1,
    CLASS_URGENT = 3'd2,
    CLASS_HIGH   = 3'd3,
    CLASS_MEDIUM = 3'd4,
    CLASS_LOW    = 3'd5
  } class_e;

  // Round robin uses the urgent pointer for every SQ
  typedef enum logic [1:0] {
    PTR_URGENT = 2'd0,
    PTR_HIGH   = 2'd1,
    PTR_MEDIUM = 2'd2,
    PTR_LOW    = 2'd3
  } ptr_e;

  logic   grant_valid_q;
  grant_t grant_q;
  class_e class_q, class_d;
  logic [3:0][QIDX_W-1:0] last_q;
  logic [2:0][CREDIT_W-1:0] credit_q, credit_d;

  // ------------------------------------------------------------------
  // Candidates
  // ------------------------------------------------------------------
  logic handshake;
  logic [NUM_Q-1:0] just_granted;
  logic [NUM_Q-1:0] pending;
  logic [NUM_Q-1:0] is_admin;
  logic [3:0][NUM_Q-1:0] in_prio;
  logic [NUM_Q-1:0] class_mask;
  logic [NUM_Q-1:0] candidates;

  assign handshake = grant_valid_q && grant_ready_i;

  // The SQ granted this cycle is still pending until qtab sees the handshake
  always_comb begin
    just_granted = '0;
    if (handshake && (32'(grant_q.qid) < NUM_Q)) begin
      just_granted[grant_q.qid[QIDX_W-1:0]] = 1'b1;
    end
  end

  assign pending = sq_pending_i & ~just_granted;

  always_comb begin
    is_admin = '0;
    is_admin[0] = 1'b1;
    for (int p = 0; p < 4; p++) begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        in_prio[p][q] = (q != 0) && (sq_prio_i[q] == prio_e'(p));
      end
    end
  end

  always_comb begin
    class_mask = '0;
    if (!arb_cfg_i.wrr) begin
      class_mask = '1;
    end else begin
      case (class_q)
        CLASS_ADMIN:  class_mask = is_admin;
        CLASS_URGENT: class_mask = in_prio[PRIO_URGENT];
        CLASS_HIGH:   class_mask = in_prio[PRIO_HIGH];
        CLASS_MEDIUM: class_mask = in_prio[PRIO_MEDIUM];
        CLASS_LOW:    class_mask = in_prio[PRIO_LOW];
        CLASS_NONE:   class_mask = '0;
        default:      class_mask = '0;
      endcase
    end
  end

  assign candidates = pending & class_mask;

  // ------------------------------------------------------------------
  // Pick
  // ------------------------------------------------------------------
  ptr_e pick_ptr;
  logic pick_found;
  logic [QIDX_W-1:0] pick;
  logic load;
  logic [3:0] burst;

  always_comb begin
    case (class_q)
      CLASS_HIGH:                            pick_ptr = PTR_HIGH;
      CLASS_MEDIUM:                          pick_ptr = PTR_MEDIUM;
      CLASS_LOW:                             pick_ptr = PTR_LOW;
      CLASS_NONE, CLASS_ADMIN, CLASS_URGENT: pick_ptr = PTR_URGENT;
      default:                               pick_ptr = PTR_URGENT;
    endcase
    if (!arb_cfg_i.wrr) begin
      pick_ptr = PTR_URGENT;
    end
  end

  tn_arb_pick #(
      .WIDTH(NUM_Q)
  ) u_pick (
      .vec_i  (candidates),
      .last_i (last_q[pick_ptr]),
      .found_o(pick_found),
      .pick_o (pick)
  );

  // Arbitration burst 7 means no limit, and a fetch never exceeds 8
  assign burst = (arb_cfg_i.ab >= 3'd3) ? 4'd8 : (4'd1 << arb_cfg_i.ab);

  assign load  = pick_found && (!grant_valid_q || grant_ready_i);

  // ------------------------------------------------------------------
  // Class for the next cycle
  // ------------------------------------------------------------------
  logic any_admin, any_urgent;
  logic [2:0] any_weighted;
  logic [2:0][CREDIT_W-1:0] credit_next;
  logic [2:0][CREDIT_W-1:0] weight;
  logic [2:0] ready_weighted;
  logic reload;

  assign any_admin = pending[0];
  assign any_urgent = |(pending & in_prio[PRIO_URGENT]);
  assign any_weighted[0] = |(pending & in_prio[PRIO_HIGH]);
  assign any_weighted[1] = |(pending & in_prio[PRIO_MEDIUM]);
  assign any_weighted[2] = |(pending & in_prio[PRIO_LOW]);

  // Weights are zero based, so a weight field of 0 is one command a round
  assign weight[0] = CREDIT_W'(arb_cfg_i.hpw) + 1'b1;
  assign weight[1] = CREDIT_W'(arb_cfg_i.mpw) + 1'b1;
  assign weight[2] = CREDIT_W'(arb_cfg_i.lpw) + 1'b1;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      credit_next[c] = credit_q[c];
      if (load && arb_cfg_i.wrr && (class_q == class_e'(int'(CLASS_HIGH) + c))) begin
        credit_next[c] = (credit_q[c] > CREDIT_W'(burst)) ? credit_q[c] - CREDIT_W'(burst) : '0;
      end
      ready_weighted[c] = any_weighted[c] && (credit_next[c] != '0);
    end
    reload = (|any_weighted) && !(|ready_weighted);
  end

  always_comb begin
    credit_d = reload ? weight : credit_next;
    class_d  = CLASS_NONE;
    if (any_admin) begin
      class_d = CLASS_ADMIN;
    end else if (any_urgent) begin
      class_d = CLASS_URGENT;
    end else if (reload) begin
      class_d = any_weighted[0] ? CLASS_HIGH : (any_weighted[1] ? CLASS_MEDIUM : CLASS_LOW);
    end else if (ready_weighted[0]) begin
      class_d = CLASS_HIGH;
    end else if (ready_weighted[1]) begin
      class_d = CLASS_MEDIUM;
    end else if (ready_weighted[2]) begin
      class_d = CLASS_LOW;
    end
  end

  // ------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
      class_q       <= CLASS_NONE;
      last_q        <= '0;
      credit_q      <= '0;
    end else if (clr_i) begin
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
      class_q       <= CLASS_NONE;
      last_q        <= '0;
      credit_q      <= '0;
    end else begin
      if (load) begin
        grant_valid_q    <= 1'b1;
        grant_q          <= '{qid: qid_t'(pick), count: burst};
        last_q[pick_ptr] <= pick;
      end else if (grant_ready_i) begin
        grant_valid_q <= 1'b0;
      end
      class_q  <= class_d;
      credit_q <= credit_d;
    end
  end

  assign grant_valid_o = grant_valid_q;
  assign grant_o = grant_q;
  assign busy_o = grant_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(ArbGrantStable, grant_valid_o, grant_ready_i, grant_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT(ArbGrantCount, !grant_valid_o || (grant_o.count >= 4'd1 && grant_o.count <= 4'd8),
             clk_i, rst_ni)
  `TN_ASSERT(ArbGrantInRange, !grant_valid_o || (32'(grant_o.qid) < NUM_Q), clk_i, rst_ni)
  `TN_ASSERT(ArbPickWasPending, !load || candidates[pick], clk_i, rst_ni)
  `TN_ASSERT(ArbNoRegrant, !(load && handshake && (qid_t'(pick) == grant_q.qid)), clk_i, rst_ni)

endmodule
