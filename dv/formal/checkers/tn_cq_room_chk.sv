// CQ never written past the host's head, checked at the tn_qtab ports
//
// We keep a copy of every CQ, apply each operation when tn_qtab takes it and
// predict each post, then compare the post's response with the prediction.
// Operations whose order the specification leaves free (a creation or
// firmware write waiting in tn_qtab, the admin load, a change of rdy_i) make
// their queue uncertain, and it is skipped until it is created again. The
// proof environment never does that.
module tn_cq_room_chk
  import tn_pkg::*;
#(
    parameter int unsigned POST_DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic rdy_i,

    // Only ACQS and the page bits of ACQ are loaded into CQ 0
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   adm_load_i,
    input aqa_t   aqa_i,
    input haddr_t acq_i,
    input logic   adm_load_done_i,

    input logic db_valid_i,
    input logic db_ready_i,
    input db_evt_t db_i,

    input logic qop_valid_i,
    input logic qop_ready_i,
    input qop_req_t qop_i,
    input logic qop_rsp_valid_i,
    input status_t qop_rsp_i,

    input logic cqp_valid_i,
    input logic cqp_ready_i,
    input cqp_req_t cqp_i,
    input logic cqp_rsp_valid_i,
    input cqp_rsp_t cqp_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic rb_valid_i,
    input logic rb_ready_i,
    input rb_req_t rb_req_i,
    input logic rb_rsp_valid_i
);

  localparam int unsigned ENT_W = QPTR_W + 1;
  localparam int unsigned POST_W = $clog2(POST_DEPTH);
  localparam int unsigned QIDX_W = $clog2(NUM_Q);
  localparam int unsigned RDY_HOLD = 4;

  typedef logic [ENT_W-1:0] ent_t;

  typedef struct packed {
    logic   exists;
    logic   sure;
    logic   size_known;
    logic   base_known;
    qptr_t  size;
    haddr_t base;
    qptr_t  head;
    qptr_t  tail;
    logic   phase;
    qptr_t  dut_tail;
    logic   dut_phase;
  } cq_model_t;

  typedef struct packed {
    qid_t  cqid;
    logic  ok;
    qptr_t head;
  } post_t;

  // Entries from a to b going forward in a queue of size + 1 entries
  function automatic ent_t fwd_dist(qptr_t a, qptr_t b, qptr_t size);
    if (b >= a) begin
      return ent_t'(b) - ent_t'(a);
    end
    return ent_t'(b) + ent_t'(size) + 1'b1 - ent_t'(a);
  endfunction

  function automatic qptr_t next_ptr(qptr_t ptr, qptr_t size);
    return (ptr == size) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic in_range(qid_t qid);
    return 32'(qid) < NUM_Q;
  endfunction

  cq_model_t [NUM_Q-1:0] cq_q, cq_d;
  post_t [POST_DEPTH-1:0] post_q, post_d;
  logic [POST_W:0] post_cnt_q, post_cnt_d;
  logic qop_open_q, qop_open_d;
  qop_req_t qop_q, qop_d;
  logic rb_open_q, rb_open_d;
  rb_req_t rb_q, rb_d;
  logic adm_load_q;
  logic loading_q, loading_d;
  logic rdy_q;
  logic [$clog2(RDY_HOLD+1)-1:0] db_recent_q, db_recent_d;

  logic db_fire, cqp_fire, qop_fire, rb_fire;
  logic  adm_edge;
  logic  rdy_changed;
  post_t post_head;
  post_t post;

  assign db_fire = db_valid_i && db_ready_i;
  assign cqp_fire = cqp_valid_i && cqp_ready_i;
  assign qop_fire = qop_valid_i && qop_ready_i;
  assign rb_fire = rb_valid_i && rb_ready_i;
  assign adm_edge = adm_load_i && !adm_load_q;
  assign rdy_changed = (rdy_i != rdy_q);
  assign post_head = post_q[0];

  // Firmware writes into the CQ table
  logic rb_cq_write;
  logic [7:0] rb_qnum;
  logic [2:0] rb_field;

  assign rb_cq_write = rb_q.write && (rb_q.addr[15:13] == 3'b011);
  assign rb_qnum = rb_q.addr[12:5];
  assign rb_field = rb_q.addr[4:2];

  // Operations whose order is not fixed by the specification
  logic [NUM_Q-1:0] unsure;

  always_comb begin
    unsure = '0;
    if (db_fire && db_i.cq && in_range(
            db_i.qid
        ) && ((qop_open_q && qop_q.qid == db_i.qid) ||
              (rb_open_q && rb_cq_write && rb_qnum == db_i.qid))) begin
      unsure[QIDX_W'(db_i.qid)] = 1'b1;
    end
    if (cqp_fire && in_range(
            cqp_i.cqid
        ) && ((qop_open_q && qop_q.qid == cqp_i.cqid) ||
              (rb_open_q && rb_cq_write && rb_qnum == cqp_i.cqid))) begin
      unsure[QIDX_W'(cqp_i.cqid)] = 1'b1;
    end
    if (loading_q && ((db_fire && db_i.cq && db_i.qid == '0) || (cqp_fire && cqp_i.cqid == '0))) begin
      unsure[0] = 1'b1;
    end
    if (adm_edge && (qop_open_q || rb_open_q || db_fire || cqp_fire || post_cnt_q != '0)) begin
      unsure[0] = 1'b1;
    end
    if ((adm_edge || loading_q) && ((qop_fire && qop_i.qid == '0)
        || (rb_fire && rb_req_i.write && rb_req_i.addr[15:13] == 3'b011 && rb_req_i.addr[12:5] == '0)
        || (qop_open_q && qop_q.qid == '0) || (rb_open_q && rb_cq_write && rb_qnum == '0))) begin
      unsure[0] = 1'b1;
    end
    if ((rdy_changed && db_recent_q != '0) || (db_fire && db_i.cq && rdy_changed)
        || (qop_fire && qop_open_q) || (rb_fire && rb_open_q)
        || (clr_i && (qop_open_q || rb_open_q || db_fire || cqp_fire || qop_fire || rb_fire
        || loading_q || adm_edge))) begin
      unsure = '1;
    end
  end

`ifdef FORMAL
  logic ambiguous;

  assign ambiguous = |unsure;
`endif

  // Bases are page aligned, so the low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cq_model_t created(qptr_t size, haddr_t base);
    return
    '{
        exists: 1'b1,
        sure: 1'b1,
        size_known: 1'b1,
        base_known: 1'b1,
        size: size,
        base: {base[HADDR_W-1:PAGE_SHIFT], PAGE_SHIFT'(0)},
        head: '0,
        tail: '0,
        phase: 1'b1,
        dut_tail: '0,
        dut_phase: 1'b1
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic  [NUM_Q-1:0] post_ok;
  qptr_t [NUM_Q-1:0] post_host_head;

  // One CQ's copy, in the CQ pipeline's own order. Each queue is updated by
  // the operations that name it, which keeps the model free of wide index
  // muxes and the proofs faster.
  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      cq_model_t c;
      c = cq_q[q];

      // Post response moves our copy of the tail
      if (cqp_rsp_valid_i && post_cnt_q != '0 && cqp_rsp_i.ok && post_head.cqid == qid_t'(q)) begin
        if (c.dut_tail == c.size) begin
          c.dut_phase = !c.dut_phase;
        end
        c.dut_tail = next_ptr(c.dut_tail, c.size);
      end

      if (adm_edge && q == 0) begin
        c = created(qptr_t'(aqa_i.acqs), acq_i);
      end

      // Head doorbell
      if (db_fire && db_i.cq && rdy_i && db_i.qid == qid_t'(q) && c.exists
          && db_i.value <= c.size
          && fwd_dist(
              c.head, db_i.value, c.size
          ) <= fwd_dist(
              c.head, c.tail, c.size
          )) begin
        c.head = db_i.value;
      end

      // Post, predicted now
      post_ok[q] = c.exists && next_ptr(c.tail, c.size) != c.head;
      post_host_head[q] = c.head;
      if (cqp_fire && cqp_i.cqid == qid_t'(q) && post_ok[q]) begin
        if (c.tail == c.size) begin
          c.phase = !c.phase;
        end
        c.tail = next_ptr(c.tail, c.size);
      end

      // Queue creation, applied at its response
      if (qop_rsp_valid_i && qop_open_q && qop_q.op == QOP_CREATE_CQ && qop_q.qid == qid_t'(q)
          && status_is_ok(
              qop_rsp_i
          )) begin
        c = created(qop_q.size, qop_q.base);
      end

      // Firmware write, applied at its response
      if (rb_rsp_valid_i && rb_open_q && rb_cq_write && rb_qnum == 8'(q)) begin
        if (!cq_q[q].exists) begin
          case (rb_field)
            3'd0: begin
              c.base[31:0] = {rb_q.wdata[31:PAGE_SHIFT], PAGE_SHIFT'(0)};
              c.base_known = 1'b1;
            end
            3'd1: c.base[63:32] = rb_q.wdata;
            3'd2: begin
              c.size = rb_q.wdata[QPTR_W-1:0];
              c.size_known = 1'b1;
            end
            3'd3: begin
              if (rb_q.wdata[16]) begin
                c = created(c.size, c.base);
                c.sure = cq_q[q].size_known && cq_q[q].base_known;
              end
            end
            default: ;
          endcase
        end else if (rb_field == 3'd3 && !rb_q.wdata[16]) begin
          c.exists = 1'b0;
        end
      end

      if (unsure[q]) begin
        c.sure = 1'b0;
      end

      // Controller clear deletes every queue, the tables keep base and size
      if (clr_i) begin
        c.exists = 1'b0;
      end

      cq_d[q] = c;
    end
  end

  // Pending operations
  always_comb begin
    post_d = post_q;
    post_cnt_d = post_cnt_q;
    qop_open_d = qop_open_q;
    qop_d = qop_q;
    rb_open_d = rb_open_q;
    rb_d = rb_q;
    loading_d = loading_q;
    db_recent_d = db_fire ? 3'(RDY_HOLD) : (db_recent_q != '0 ? db_recent_q - 1'b1 : '0);

    if (cqp_rsp_valid_i && post_cnt_q != '0) begin
      for (int unsigned i = 0; i < POST_DEPTH - 1; i++) begin
        post_d[i] = post_q[i+1];
      end
      post_cnt_d = post_cnt_q - 1'b1;
    end

    post = '{cqid: cqp_i.cqid, ok: 1'b0, head: '0};
    if (in_range(cqp_i.cqid)) begin
      post.ok   = post_ok[QIDX_W'(cqp_i.cqid)];
      post.head = post_host_head[QIDX_W'(cqp_i.cqid)];
    end
    if (cqp_fire && post_cnt_d < (POST_W + 1)'(POST_DEPTH)) begin
      post_d[post_cnt_d[POST_W-1:0]] = post;
      post_cnt_d = post_cnt_d + 1'b1;
    end

    if (adm_edge) begin
      loading_d = 1'b1;
    end
    if (adm_load_done_i) begin
      loading_d = 1'b0;
    end

    if (qop_rsp_valid_i) begin
      qop_open_d = 1'b0;
    end
    if (qop_fire) begin
      qop_open_d = 1'b1;
      qop_d = qop_i;
    end

    if (rb_rsp_valid_i) begin
      rb_open_d = 1'b0;
    end
    if (rb_fire) begin
      rb_open_d = 1'b1;
      rb_d = rb_req_i;
    end

    if (clr_i) begin
      post_cnt_d = '0;
      qop_open_d = 1'b0;
      loading_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        cq_q[q] <= '0;
      end
      post_cnt_q <= '0;
      qop_open_q <= 1'b0;
      rb_open_q <= 1'b0;
      adm_load_q <= 1'b0;
      loading_q <= 1'b0;
      rdy_q <= 1'b0;
      db_recent_q <= '0;
    end else begin
      cq_q <= cq_d;
      post_cnt_q <= post_cnt_d;
      qop_open_q <= qop_open_d;
      rb_open_q <= rb_open_d;
      adm_load_q <= adm_load_i;
      loading_q <= loading_d;
      rdy_q <= rdy_i;
      db_recent_q <= db_recent_d;
    end
  end

  // Payload registers
  always_ff @(posedge clk_i) begin
    post_q <= post_d;
    qop_q  <= qop_d;
    rb_q   <= rb_d;
  end

  // Checked posts
  // The checks use the CQ's size, base and our copy of its tail only
  /* verilator lint_off UNUSEDSIGNAL */
  cq_model_t rsp_cq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_checked;
  logic rsp_in_range;
  haddr_t rsp_addr;
  ent_t rsp_used;

  assign rsp_in_range = in_range(post_head.cqid);
  assign rsp_cq = rsp_in_range ? cq_q[QIDX_W'(post_head.cqid)] : '0;
  assign rsp_checked = cqp_rsp_valid_i && post_cnt_q != '0 && rsp_in_range && rsp_cq.sure;
  assign rsp_addr = rsp_cq.base + HADDR_W'({rsp_cq.dut_tail, 4'b0});
  assign rsp_used = fwd_dist(post_head.head, rsp_cq.dut_tail, rsp_cq.size) + 1'b1;

`ifdef FORMAL
  // Environment that keeps every operation's order defined
  always_comb begin
    if (rst_ni) begin
      assume (!ambiguous);
      assume (!(qop_valid_i && qop_open_q));
      assume (!(rb_valid_i && rb_open_q));
      assume (post_cnt_q < (POST_W + 1)'(POST_DEPTH) || !cqp_valid_i);
    end
  end

  // One expression each
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CqpRspExpected : assert (!cqp_rsp_valid_i || post_cnt_q != '0);
      CqpRspSameCq :
      assert (!cqp_rsp_valid_i || post_cnt_q == '0 || cqp_rsp_i.cqid == post_head.cqid);
      CqpOkWhenRoom : assert (!rsp_checked || cqp_rsp_i.ok == post_head.ok);
      CqNotPastHead : assert (!rsp_checked || !cqp_rsp_i.ok || rsp_used <= ent_t'(rsp_cq.size));
      CqpEntryAddr : assert (!rsp_checked || !cqp_rsp_i.ok || cqp_rsp_i.addr == rsp_addr);
      CqpPhase : assert (!rsp_checked || !cqp_rsp_i.ok || cqp_rsp_i.phase == rsp_cq.dut_phase);
      CoverPostOk : cover (rsp_checked && cqp_rsp_i.ok);
      CoverPostFull : cover (rsp_checked && !cqp_rsp_i.ok && rsp_cq.exists);
      CoverPostWrap : cover (rsp_checked && cqp_rsp_i.ok && !cqp_rsp_i.phase);
    end
  end
`else
  CqpRspExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cqp_rsp_valid_i |-> post_cnt_q != '0);
  CqpRspSameCq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cqp_rsp_valid_i && post_cnt_q != '0) |-> cqp_rsp_i.cqid == post_head.cqid);
  CqpOkWhenRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_checked |-> cqp_rsp_i.ok == post_head.ok);
  CqNotPastHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_checked && cqp_rsp_i.ok) |-> rsp_used <= ent_t'(rsp_cq.size));
  CqpEntryAddr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_checked && cqp_rsp_i.ok) |-> cqp_rsp_i.addr == rsp_addr);
  CqpPhase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_checked && cqp_rsp_i.ok) |-> cqp_rsp_i.phase == rsp_cq.dut_phase);
  CqPostQueueRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cqp_fire |-> post_cnt_q < (POST_W + 1)'(POST_DEPTH) || cqp_rsp_valid_i);

  CoverPostFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_checked && !cqp_rsp_i.ok);
  CoverPostWrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_checked && cqp_rsp_i.ok && rsp_cq.dut_tail == rsp_cq.size && rsp_cq.size != '0);
`endif

endmodule
