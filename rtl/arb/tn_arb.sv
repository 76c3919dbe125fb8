// SQ arbiter
//
// We grant one SQ a cycle from the pending vector. In round robin every SQ
// takes its turn after the last one granted. In weighted round robin the
// admin SQ and then the urgent class go first, and the high, medium and low
// classes share what is left by weight credits. The class is chosen a cycle
// ahead from the SQs that are pending or waiting for their reserve reply, so
// a class whose SQs all wait is held rather than passed over.
module tn_arb
  import tn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clr_i,
    output logic                 busy_o,
    input  arb_cfg_t             arb_cfg_i,
    input  logic     [NUM_Q-1:0] sq_pending_i,
    input  logic     [NUM_Q-1:0] sq_waiting_i,
    input  prio_e    [NUM_Q-1:0] sq_prio_i,
    output logic                 grant_valid_o,
    input  logic                 grant_ready_i,
    output grant_t               grant_o,
    input  logic                 refund_valid_i,
    input  grant_t               refund_i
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

  logic grant_valid_q;
  grant_t grant_q;
  ptr_e grant_ptr_q;
  logic [QIDX_W-1:0] grant_prev_q;
  class_e class_q, class_d;
  logic [3:0][QIDX_W-1:0] last_q;
  logic [2:0][CREDIT_W-1:0] credit_q, credit_d;
  logic [2:0][CREDIT_W-1:0] grant_credit_q;

  // ------------------------------------------------------------------
  // Candidates
  // ------------------------------------------------------------------
  logic live;
  logic drop;
  logic handshake;
  logic [NUM_Q-1:0] just_granted;
  logic [NUM_Q-1:0] pending;
  logic [NUM_Q-1:0] is_admin;
  logic [3:0][NUM_Q-1:0] in_prio;
  logic [NUM_Q-1:0] class_mask;
  logic [NUM_Q-1:0] candidates;

  // A grant whose SQ has left the pending vector (no tags left, fetch
  // stopped, CQ blocked) is withdrawn rather than handed over, because
  // tn_sqf would turn it into a reserve of nothing and the SQ would lose its
  // turn. The pointer and all three credits then go back to what they were
  // before the pick, which also undoes a reload that the pick set off.
  assign live = (32'(grant_q.qid) < NUM_Q) && sq_pending_i[grant_q.qid[QIDX_W-1:0]];
  assign drop = grant_valid_q && !live;
  assign handshake = grant_valid_q && live && grant_ready_i;

  // The SQ granted this cycle is still pending until qtab sees the handshake.
  // The mask leaves out live to keep it off the pick path, which is safe
  // because a grant that is not live has its pending bit low already.
  always_comb begin
    just_granted = '0;
    if (grant_valid_q && grant_ready_i && (32'(grant_q.qid) < NUM_Q)) begin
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
  logic pick_moves;
  logic load;
  logic [3:0] burst;
  logic [3:0] count;
  logic weighted;
  logic [CREDIT_W-1:0] class_credit;
  logic [CREDIT_W-1:0] class_weight;
  logic [2:0][CREDIT_W-1:0] weight;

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

  // Grant count
  assign weighted = arb_cfg_i.wrr && (pick_ptr != PTR_URGENT);
  always_comb begin
    case (pick_ptr)
      PTR_HIGH: begin
        class_credit = credit_q[0];
        class_weight = weight[0];
      end
      PTR_MEDIUM: begin
        class_credit = credit_q[1];
        class_weight = weight[1];
      end
      PTR_LOW: begin
        class_credit = credit_q[2];
        class_weight = weight[2];
      end
      PTR_URGENT: begin
        class_credit = '0;
        class_weight = '0;
      end
      default: begin
        class_credit = '0;
        class_weight = '0;
      end
    endcase
  end

  // A weighted grant takes no more than its class has left, so a weight
  // below the burst still sets the share. The inputs are registers and
  // settings, which keeps the compares off the pick path. The weight only
  // matters for the rest of a round in which the weights were lowered.
  always_comb begin
    count = burst;
    if (weighted && (class_credit < CREDIT_W'(count))) begin
      count = class_credit[3:0];
    end
    if (weighted && (class_weight < CREDIT_W'(count))) begin
      count = class_weight[3:0];
    end
  end

  // The admin SQ is a class of one, so its grants leave the urgent pointer alone
  assign pick_moves = !(arb_cfg_i.wrr && (class_q == CLASS_ADMIN));

  assign load = pick_found && (!grant_valid_q || handshake);

  // ------------------------------------------------------------------
  // Class for the next cycle
  // ------------------------------------------------------------------
  logic [NUM_Q-1:0] present;
  logic any_admin, any_urgent;
  logic [2:0] any_weighted;
  logic [2:0][CREDIT_W-1:0] refund;
  logic [2:0][CREDIT_W-1:0] held_credit;
  logic [2:0][CREDIT_W-1:0] credit_back;
  prio_e refund_prio;

  // An SQ waiting for its reserve reply keeps its class, which then picks
  // nothing until the reply puts the SQ back in the pending vector. The SQ
  // taken this cycle counts as present too, as it waits from the next cycle.
  assign present = sq_pending_i | sq_waiting_i;

  assign any_admin = present[0];
  assign any_urgent = |(present & in_prio[PRIO_URGENT]);
  assign any_weighted[0] = |(present & in_prio[PRIO_HIGH]);
  assign any_weighted[1] = |(present & in_prio[PRIO_MEDIUM]);
  assign any_weighted[2] = |(present & in_prio[PRIO_LOW]);

  // Weights are zero based, so a weight field of 0 is one command a round
  assign weight[0] = CREDIT_W'(arb_cfg_i.hpw) + 1'b1;
  assign weight[1] = CREDIT_W'(arb_cfg_i.mpw) + 1'b1;
  assign weight[2] = CREDIT_W'(arb_cfg_i.lpw) + 1'b1;

  // Entries that tn_sqf or tn_qtab cut from a grant come back to the class,
  // so the credits count entries fetched. A return can land after a reload
  // and then carries into the new round.
  assign refund_prio = (32'(refund_i.qid) < NUM_Q) ? sq_prio_i[refund_i.qid[QIDX_W-1:0]] :
      PRIO_URGENT;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      refund[c] = '0;
      if (refund_valid_i && arb_cfg_i.wrr && (refund_i.qid != '0)
          && (refund_prio == prio_e'(c + 1))) begin
        refund[c] = CREDIT_W'(refund_i.count);
      end
    end
  end

  // Both adds saturate, although the credit stays below the weight plus the
  // entries of 16 fetches, because the settings can change at any time
  function automatic logic [CREDIT_W-1:0] add_credit(logic [CREDIT_W-1:0] a,
                                                     logic [CREDIT_W-1:0] b);
    logic [CREDIT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CREDIT_W] ? '1 : sum[CREDIT_W-1:0];
  endfunction

  // The copy taken at a pick also collects the returns while the grant waits
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      held_credit[c] = add_credit(grant_credit_q[c], refund[c]);
      credit_back[c] = add_credit(credit_q[c], refund[c]);
    end
  end

  // The pick is found late in the cycle, so we choose the class and the
  // credits both with and without a pick and let load select at the end.
  // Index 0 is the cycle without a pick and index 1 the cycle with one. A
  // drop only happens without a pick.
  logic [1:0][2:0][CREDIT_W-1:0] credit_next;
  logic [1:0][2:0][CREDIT_W-1:0] credit_choice;
  logic [1:0][2:0] ready_weighted;
  logic [1:0] reload;
  class_e [1:0] class_choice;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      credit_next[0][c] = drop ? held_credit[c] : credit_back[c];
      credit_next[1][c] = credit_back[c];
      if (weighted && (pick_ptr == ptr_e'(c + 1))) begin
        credit_next[1][c] = add_credit(credit_q[c] - CREDIT_W'(count), refund[c]);
      end
    end

    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < 3; c++) begin
        ready_weighted[k][c] = any_weighted[c] && (credit_next[k][c] != '0);
      end
      reload[k] = (|any_weighted) && !(|ready_weighted[k]);
      credit_choice[k] = reload[k] ? weight : credit_next[k];

      class_choice[k] = CLASS_NONE;
      if (any_admin) begin
        class_choice[k] = CLASS_ADMIN;
      end else if (any_urgent) begin
        class_choice[k] = CLASS_URGENT;
      end else if (reload[k]) begin
        class_choice[k] = any_weighted[0] ? CLASS_HIGH :
            (any_weighted[1] ? CLASS_MEDIUM : CLASS_LOW);
      end else if (ready_weighted[k][0]) begin
        class_choice[k] = CLASS_HIGH;
      end else if (ready_weighted[k][1]) begin
        class_choice[k] = CLASS_MEDIUM;
      end else if (ready_weighted[k][2]) begin
        class_choice[k] = CLASS_LOW;
      end
    end
  end

  assign class_d  = load ? class_choice[1] : class_choice[0];
  assign credit_d = load ? credit_choice[1] : credit_choice[0];

  // ------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q  <= 1'b0;
      grant_q        <= '0;
      grant_ptr_q    <= PTR_URGENT;
      grant_prev_q   <= '0;
      grant_credit_q <= '0;
      class_q        <= CLASS_NONE;
      last_q         <= '0;
      credit_q       <= '0;
    end else if (clr_i) begin
      grant_valid_q  <= 1'b0;
      grant_q        <= '0;
      grant_ptr_q    <= PTR_URGENT;
      grant_prev_q   <= '0;
      grant_credit_q <= '0;
      class_q        <= CLASS_NONE;
      last_q         <= '0;
      credit_q       <= '0;
    end else begin
      if (load) begin
        grant_valid_q  <= 1'b1;
        grant_q        <= '{qid: qid_t'(pick), count: count};
        grant_ptr_q    <= pick_ptr;
        grant_prev_q   <= last_q[pick_ptr];
        grant_credit_q <= credit_back;
        if (pick_moves) begin
          last_q[pick_ptr] <= pick;
        end
      end else begin
        grant_credit_q <= held_credit;
        if (drop) begin
          grant_valid_q <= 1'b0;
          last_q[grant_ptr_q] <= grant_prev_q;
        end else if (handshake) begin
          grant_valid_q <= 1'b0;
        end
      end
      class_q  <= class_d;
      credit_q <= credit_d;
    end
  end

  assign grant_valid_o = grant_valid_q && live;
  assign grant_o = grant_q;
  assign busy_o = grant_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(ArbGrantStable, grant_valid_q, handshake || drop, grant_q, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT(ArbGrantLive, !grant_valid_o || sq_pending_i[grant_o.qid[QIDX_W-1:0]], clk_i, rst_ni)
  `TN_ASSERT(ArbClassHasCredit, !(weighted && pick_found) || (class_credit != '0), clk_i, rst_ni)
  `TN_ASSERT(
      ArbCountInCredit,
      !(load && weighted) || (CREDIT_W'(count) <= class_credit && CREDIT_W'(count) <= class_weight),
      clk_i, rst_ni)
  `TN_ASSERT(ArbGrantCount, !grant_valid_o || (grant_o.count >= 4'd1 && grant_o.count <= 4'd8),
             clk_i, rst_ni)
  `TN_ASSERT(ArbGrantInRange, !grant_valid_o || (32'(grant_o.qid) < NUM_Q), clk_i, rst_ni)
  `TN_ASSERT(ArbPickWasPending, !load || candidates[pick], clk_i, rst_ni)
  `TN_ASSERT(ArbNoRegrant, !(load && handshake && (qid_t'(pick) == grant_q.qid)), clk_i, rst_ni)
  `TN_ASSERT(ArbWaitingNotPending, (sq_waiting_i & sq_pending_i) == '0, clk_i, rst_ni)

  // The hold is checked against the ports rather than any_admin and
  // any_urgent, so that a class choice that drops the waiting vector fails
  `TN_ASSERT(ArbAdminHeld, !(load && arb_cfg_i.wrr && class_q != CLASS_ADMIN)
             || !$past(sq_pending_i[0] || sq_waiting_i[0]), clk_i, rst_ni)
  `TN_ASSERT(ArbUrgentHeld, !(load && arb_cfg_i.wrr && weighted)
             || !$past(|((sq_pending_i | sq_waiting_i) & in_prio[PRIO_URGENT])), clk_i, rst_ni)

endmodule
