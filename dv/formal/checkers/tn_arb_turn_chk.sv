// Grants only for pending SQs, within the weights, each SQ in its turn, the
// admin SQ and the urgent class first
module tn_arb_turn_chk
  import tn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clr_i,
    input arb_cfg_t             arb_cfg_i,
    input logic     [NUM_Q-1:0] sq_pending_i,
    input logic     [NUM_Q-1:0] sq_waiting_i,
    input prio_e    [NUM_Q-1:0] sq_prio_i,
    input logic                 grant_valid_i,
    input logic                 grant_ready_i,
    input grant_t               grant_i
);

  localparam int unsigned QIDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned CLASSES = 5;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned ROUND_W = QIDX_W + 1;

  // Class 0 is the admin SQ and 1 to 4 follow the priority. In round robin
  // every SQ is in class 1.
  function automatic logic [CLASS_W-1:0] class_of(int unsigned q);
    if (!arb_cfg_i.wrr) begin
      return CLASS_W'(1);
    end
    if (q == 0) begin
      return '0;
    end
    return CLASS_W'(1) + CLASS_W'(sq_prio_i[q]);
  endfunction

  // Steps from the class pointer to an SQ, where a full round counts as NUM_Q
  function automatic logic [ROUND_W-1:0] distance(logic [QIDX_W-1:0] from, logic [QIDX_W-1:0] to);
    logic [ROUND_W-1:0] step;
    step = (to > from) ? ROUND_W'(to) - ROUND_W'(from) : ROUND_W'(NUM_Q) + ROUND_W'(to) - ROUND_W'(from);
    return step;
  endfunction

  // Settings of the cycle in which the grant shown was picked: a grant is
  // picked only in a cycle that ends with no grant held
  arb_cfg_t pick_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_cfg_q <= '0;
    end else if (!grant_valid_i || grant_ready_i) begin
      pick_cfg_q <= arb_cfg_i;
    end
  end

  logic taken;
  logic [QIDX_W-1:0] taken_qid;
  logic [CLASS_W-1:0] taken_class;
  logic [3:0] burst;
  logic [8:0] weight;

  assign taken = grant_valid_i && grant_ready_i && (32'(grant_i.qid) < NUM_Q);
  assign taken_qid = grant_i.qid[QIDX_W-1:0];
  assign taken_class = class_of(32'(taken_qid));
  assign burst = (pick_cfg_q.ab >= 3'd3) ? 4'd8 : (4'd1 << pick_cfg_q.ab);

  always_comb begin
    case (taken_class)
      CLASS_W'(2): weight = 9'(pick_cfg_q.hpw) + 9'd1;
      CLASS_W'(3): weight = 9'(pick_cfg_q.mpw) + 9'd1;
      CLASS_W'(4): weight = 9'(pick_cfg_q.lpw) + 9'd1;
      default:     weight = 9'(burst);
    endcase
  end

  // Pointer of each class: the SQ of its last grant taken
  logic [CLASSES-1:0] known_q;
  logic [CLASSES-1:0][QIDX_W-1:0] pointer_q;
  // Times the class pointer passed each SQ while it waited
  logic [NUM_Q-1:0][1:0] passed_q;
  logic [NUM_Q-1:0] passes;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      passes[q] = taken && known_q[taken_class] && (class_of(q) == taken_class) &&
          (QIDX_W'(q) != taken_qid) && (distance(pointer_q[taken_class], QIDX_W'(q)) <
                                        distance(pointer_q[taken_class], taken_qid));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q   <= '0;
      pointer_q <= '0;
      passed_q  <= '0;
    end else if (clr_i) begin
      known_q   <= '0;
      pointer_q <= '0;
      passed_q  <= '0;
    end else begin
      if (taken) begin
        known_q[taken_class]   <= 1'b1;
        pointer_q[taken_class] <= taken_qid;
      end
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        if (!sq_pending_i[q] || (taken && taken_qid == QIDX_W'(q))) begin
          passed_q[q] <= '0;
        end else if (passes[q] && passed_q[q] != '1) begin
          passed_q[q] <= passed_q[q] + 1'b1;
        end
      end
    end
  end

  logic twice;
  always_comb begin
    twice = 1'b0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      twice = twice || (passed_q[q] >= 2'd2);
    end
  end

  // Strict classes with an SQ pending or waiting for its reserve reply. A
  // grant first shown in a cycle was picked in the cycle before, from the
  // class chosen one cycle earlier still, so it is checked against the
  // classes present two cycles before it shows.
  logic admin_present, urgent_present, urgent_pending, weighted_pending;
  logic [1:0] admin_seen_q, urgent_seen_q, urgent_held_q;
  logic valid_prev_q, taken_prev_q;
  logic shown;
  logic [CLASS_W-1:0] shown_class;

  always_comb begin
    admin_present = arb_cfg_i.wrr && (sq_pending_i[0] || sq_waiting_i[0]);
    urgent_present = 1'b0;
    urgent_pending = 1'b0;
    weighted_pending = 1'b0;
    for (int unsigned q = 1; q < NUM_Q; q++) begin
      if (class_of(q) == CLASS_W'(1)) begin
        urgent_present = urgent_present || sq_pending_i[q] || sq_waiting_i[q];
        urgent_pending = urgent_pending || sq_pending_i[q];
      end else begin
        weighted_pending = weighted_pending || sq_pending_i[q];
      end
    end
    urgent_present = urgent_present && arb_cfg_i.wrr;
  end

  assign shown = grant_valid_i && (!valid_prev_q || taken_prev_q) && (32'(grant_i.qid) < NUM_Q);
  assign shown_class = class_of(32'(grant_i.qid[QIDX_W-1:0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admin_seen_q  <= '0;
      urgent_seen_q <= '0;
      urgent_held_q <= '0;
      valid_prev_q  <= 1'b0;
      taken_prev_q  <= 1'b0;
    end else if (clr_i) begin
      admin_seen_q  <= '0;
      urgent_seen_q <= '0;
      urgent_held_q <= '0;
      valid_prev_q  <= 1'b0;
      taken_prev_q  <= 1'b0;
    end else begin
      admin_seen_q  <= {admin_seen_q[0], admin_present};
      urgent_seen_q <= {urgent_seen_q[0], urgent_present};
      urgent_held_q <= {urgent_held_q[0], urgent_present && !urgent_pending && weighted_pending};
      valid_prev_q  <= grant_valid_i;
      taken_prev_q  <= grant_valid_i && grant_ready_i;
    end
  end

  logic strict_first;
  assign strict_first = !(shown && arb_cfg_i.wrr) || (shown_class == '0) ||
      (!admin_seen_q[1] && ((shown_class == CLASS_W'(1)) || !urgent_seen_q[1]));

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      ArbTakenPending : assert (!taken || sq_pending_i[taken_qid]);
      ArbCountInWeight :
      assert (!taken || (grant_i.count != '0 && 9'(grant_i.count) <= weight
          && grant_i.count <= burst));
      ArbTurn : assert (!twice);
      ArbStrictFirst : assert (strict_first);
      CoverUrgentHeld : cover (shown && shown_class == CLASS_W'(1) && urgent_held_q[1]);
      CoverPassOnce : cover (passed_q[1] == 2'd1 && taken && taken_qid == QIDX_W'(1));
      CoverLowWeight : cover (taken && taken_class == CLASS_W'(4) && grant_i.count < burst);
    end
  end
`else
  ArbTakenPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) taken |-> sq_pending_i[taken_qid]);
  ArbCountInWeight :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      taken |-> (grant_i.count != '0 && 9'(grant_i.count) <= weight && grant_i.count <= burst));
  ArbTurn :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) !twice);
  ArbStrictFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) strict_first);
`endif

endmodule
