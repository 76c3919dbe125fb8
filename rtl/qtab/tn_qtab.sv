// Queue tables
//
// We hold all SQ and CQ state. Each doorbell, reserve, fetch-done, post, SQ
// head access, queue creation, admin queue load and firmware access becomes
// one operation of the SQ or the CQ pipeline, and its result leaves from the
// last stage. The pending and waiting vectors for the arbiter come from
// per-queue flops.
module tn_qtab
  import tn_pkg::*;
  import tn_qtab_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic ret_i,
    output logic busy_o,
    input  logic rdy_i,
    input  logic fetch_en_i,

    // Doorbells
    input  logic    db_valid_i,
    output logic    db_ready_o,
    input  db_evt_t db_i,
    output logic    dberr_valid_o,
    output dberr_t  dberr_o,

    // Admin queue load
    input  logic   adm_load_i,
    input  aqa_t   aqa_i,
    // Queue bases are 4 KiB aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  haddr_t asq_i,
    input  haddr_t acq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   adm_load_done_o,

    // Arbitration
    output logic  [NUM_Q-1:0] sq_pending_o,
    output logic  [NUM_Q-1:0] sq_waiting_o,
    output prio_e [NUM_Q-1:0] sq_prio_o,
    input  logic              grant_set_i,
    input  qid_t              grant_qid_i,
    input  logic              admin_tag_avail_i,
    input  logic              io_tag_avail_i,

    // Fetch
    input  logic     rsv_valid_i,
    output logic     rsv_ready_o,
    input  rsv_req_t rsv_i,
    output logic     rsv_rsp_valid_o,
    output rsv_rsp_t rsv_rsp_o,
    input  logic     fdone_valid_i,
    output logic     fdone_ready_o,
    input  fdone_t   fdone_i,

    // Queue creation
    input  logic     qop_valid_i,
    output logic     qop_ready_o,
    input  qop_req_t qop_i,
    output logic     qop_rsp_valid_o,
    output status_t  qop_rsp_o,

    // Completion
    input  logic                 cqp_valid_i,
    output logic                 cqp_ready_o,
    // A drain post is checked like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input  cqp_req_t             cqp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 cqp_rsp_valid_o,
    output cqp_rsp_t             cqp_rsp_o,
    input  logic                 sqh_valid_i,
    output logic                 sqh_ready_o,
    input  sqh_req_t             sqh_i,
    output logic                 sqh_rsp_valid_o,
    output sqh_rsp_t             sqh_rsp_o,
    output logic                 drain_valid_o,
    input  logic                 drain_ready_i,
    output qid_t                 drain_qid_o,
    input  logic     [NUM_Q-1:0] cq_parked_i,

    // Firmware access
    input  logic    rb_valid_i,
    output logic    rb_ready_o,
    input  rb_req_t rb_req_i,
    output logic    rb_rsp_valid_o,
    output rb_rsp_t rb_rsp_o
);

  `include "tn_assert.svh"

  // ------------------------------------------------------------------
  // Admin queue load
  // ------------------------------------------------------------------
  logic adm_load_q, load_pending_q;
  logic sq_load_ready, cq_load_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_load_q <= 1'b0;
      load_pending_q <= 1'b0;
    end else begin
      adm_load_q <= adm_load_i;
      if (clr_i) begin
        load_pending_q <= 1'b0;
      end else if (adm_load_i && !adm_load_q) begin
        load_pending_q <= 1'b1;
      end else if (sq_load_ready) begin
        load_pending_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Held requests
  // ------------------------------------------------------------------
  // Creation and firmware fields are read in stage 2, so we keep them from
  // the handshake until the result, and take one of each at a time.
  qop_req_t qop_q;
  rb_req_t  rb_q;
  logic qop_busy_q, rb_busy_q, rb_orphan_q;
  qop_req_t qop_held;
  // Byte strobes are ignored, every write is a whole word
  /* verilator lint_off UNUSEDSIGNAL */
  rb_req_t  rb_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic qop_accept, rb_accept;
  logic qop_done, rb_done;

  assign qop_held = qop_busy_q ? qop_q : qop_i;
  assign rb_held  = rb_busy_q ? rb_q : rb_req_i;

  // ------------------------------------------------------------------
  // Pipelines
  // ------------------------------------------------------------------
  logic sq_db_valid, sq_db_ready, cq_db_valid, cq_db_ready;
  logic sq_create_valid, sq_create_ready, cq_create_valid, cq_create_ready;
  logic sq_rb_valid, sq_rb_ready, cq_rb_valid, cq_rb_ready;
  logic   rb_to_cq;

  logic   take_valid;
  qidx_t  take_cqidx;
  count_t take_count;

  logic sq_done_valid, cq_done_valid;
  sq_op_e sq_done_op;
  cq_op_e cq_done_op;
  // Each pipeline reports every field of its last stage, and only some of
  // them leave the unit
  /* verilator lint_off UNUSEDSIGNAL */
  op_args_t sq_done_args, cq_done_args;
  sq_result_t sq_done_result;
  cq_result_t cq_done_result;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_Q-1:0] sq_ready, cq_exists, cq_waiting, cq_blocked;
  logic [NUM_Q-1:0] sq_exists, sq_waiting;
  free_t [NUM_Q-1:0] cq_free;
  inflight_t [NUM_Q-1:0] cq_inflight;
  logic cq_unblock;
  qidx_t cq_unblock_cqidx;
  logic sq_busy, cq_busy;
  logic [NUM_Q-1:0] cq_parked_q;
  logic [NUM_Q-1:0] parked_fall;
  logic parked_fall_any, parked_fall_many;
  qidx_t parked_fall_cqidx;

  // Doorbells before the controller is ready are taken and dropped
  assign sq_db_valid = db_valid_i && rdy_i && !db_i.cq;
  assign cq_db_valid = db_valid_i && rdy_i && db_i.cq;
  assign db_ready_o = !rdy_i || (db_i.cq ? cq_db_ready : sq_db_ready);

  assign sq_create_valid = qop_valid_i && !qop_busy_q && (qop_i.op == QOP_CREATE_SQ);
  assign cq_create_valid = qop_valid_i && !qop_busy_q && (qop_i.op == QOP_CREATE_CQ);
  assign qop_ready_o = sq_create_ready || cq_create_ready;
  assign qop_accept = qop_valid_i && qop_ready_o;

  assign rb_to_cq = rb_in_window(rb_req_i.addr) && rb_table(rb_req_i.addr);
  assign sq_rb_valid = rb_valid_i && !rb_busy_q && !rb_to_cq;
  assign cq_rb_valid = rb_valid_i && !rb_busy_q && rb_to_cq;
  assign rb_ready_o = sq_rb_ready || cq_rb_ready;
  assign rb_accept = rb_valid_i && rb_ready_o;

  assign cq_blocked = cq_waiting | cq_parked_q;

  // CQs whose parked list emptied. tn_cq empties one list a cycle, so we
  // encode the bit as a CQ number with an OR per index bit, and release every
  // blocked SQ in the cycle where more than one bit falls.
  assign parked_fall = cq_parked_q & ~cq_parked_i;
  assign parked_fall_any = |parked_fall;
  for (genvar b = 0; b < QIDX_W; b++) begin : g_fall_index
    logic [NUM_Q-1:0] with_bit;
    for (genvar q = 0; q < NUM_Q; q++) begin : g_queue
      assign with_bit[q] = parked_fall[q] && 1'(q >> b);
    end
    assign parked_fall_cqidx[b] = |with_bit;
  end
  assign parked_fall_many = |(parked_fall & ~({{(NUM_Q - 1) {1'b0}}, 1'b1} << parked_fall_cqidx));

  tn_qtab_sq u_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .ret_i         (ret_i),
      .load_valid_i  (load_pending_q),
      .load_ready_o  (sq_load_ready),
      .adm_base_i    (asq_i[HADDR_W-1:PAGE_SHIFT]),
      .adm_size_i    (qptr_t'(aqa_i.asqs)),
      .db_valid_i    (sq_db_valid),
      .db_ready_o    (sq_db_ready),
      .db_qid_i      (db_i.qid),
      .db_value_i    (db_i.value),
      .rsv_valid_i   (rsv_valid_i),
      .rsv_ready_o   (rsv_ready_o),
      .rsv_i         (rsv_i),
      .fdone_valid_i (fdone_valid_i),
      .fdone_ready_o (fdone_ready_o),
      .fdone_i       (fdone_i),
      .sqh_valid_i   (sqh_valid_i),
      .sqh_ready_o   (sqh_ready_o),
      .sqh_i         (sqh_i),
      .create_valid_i(sq_create_valid),
      .create_ready_o(sq_create_ready),
      .create_i      (qop_held),
      .rb_valid_i    (sq_rb_valid),
      .rb_ready_o    (sq_rb_ready),
      .rb_write_i    (rb_held.write),
      .rb_addr_i     (rb_held.addr),
      .rb_wdata_i    (rb_held.wdata),
      .cq_exists_i   (cq_exists),
      .cq_blocked_i  (cq_blocked),
      .cq_free_i     (cq_free),
      .cq_inflight_i (cq_inflight),
      .release_i     ({parked_fall_any, cq_unblock}),
      .release_cq_i  ({parked_fall_cqidx, cq_unblock_cqidx}),
      .release_all_i (parked_fall_many),
      .grant_set_i   (grant_set_i),
      .grant_qid_i   (grant_qid_i),
      .take_valid_o  (take_valid),
      .take_cqidx_o  (take_cqidx),
      .take_count_o  (take_count),
      .done_valid_o  (sq_done_valid),
      .done_op_o     (sq_done_op),
      .done_args_o   (sq_done_args),
      .done_result_o (sq_done_result),
      .exists_o      (sq_exists),
      .ready_o       (sq_ready),
      .waiting_o     (sq_waiting),
      .prio_o        (sq_prio_o),
      .busy_o        (sq_busy)
  );

  tn_qtab_cq u_cq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .ret_i         (ret_i),
      .load_valid_i  (load_pending_q),
      .load_ready_o  (cq_load_ready),
      .adm_base_i    (acq_i[HADDR_W-1:PAGE_SHIFT]),
      .adm_size_i    (qptr_t'(aqa_i.acqs)),
      .db_valid_i    (cq_db_valid),
      .db_ready_o    (cq_db_ready),
      .db_qid_i      (db_i.qid),
      .db_value_i    (db_i.value),
      .post_valid_i  (cqp_valid_i),
      .post_ready_o  (cqp_ready_o),
      .post_cqid_i   (cqp_i.cqid),
      .create_valid_i(cq_create_valid),
      .create_ready_o(cq_create_ready),
      .create_i      (qop_held),
      .rb_valid_i    (cq_rb_valid),
      .rb_ready_o    (cq_rb_ready),
      .rb_write_i    (rb_held.write),
      .rb_addr_i     (rb_held.addr),
      .rb_wdata_i    (rb_held.wdata),
      .take_valid_i  (take_valid),
      .take_cqidx_i  (take_cqidx),
      .take_count_i  (take_count),
      .done_valid_o  (cq_done_valid),
      .done_op_o     (cq_done_op),
      .done_args_o   (cq_done_args),
      .done_result_o (cq_done_result),
      .exists_o      (cq_exists),
      .waiting_o     (cq_waiting),
      .free_o        (cq_free),
      .inflight_o    (cq_inflight),
      .unblock_o     (cq_unblock),
      .unblock_cq_o  (cq_unblock_cqidx),
      .busy_o        (cq_busy)
  );

  // ------------------------------------------------------------------
  // Results
  // ------------------------------------------------------------------
  logic sq_dberr, cq_dberr;

  assign adm_load_done_o = sq_done_valid && (sq_done_op == SQ_OP_LOAD);

  assign rsv_rsp_valid_o = sq_done_valid && (sq_done_op == SQ_OP_RSV);
  assign rsv_rsp_o = '{
          qid: sq_done_args.qid,
          fidx: sq_done_args.fidx,
          count: sq_done_result.count,
          head: sq_done_result.head,
          addr: sq_done_result.addr,
          cqid: sq_done_result.cqid
      };

  // Only a head read is answered, a decrement has no response
  assign sqh_rsp_valid_o = sq_done_valid && (sq_done_op == SQ_OP_SQH_READ);
  assign sqh_rsp_o = '{sqid: sq_done_args.qid, head: sq_done_result.head};

  assign cqp_rsp_valid_o = cq_done_valid && (cq_done_op == CQ_OP_POST);
  assign cqp_rsp_o = '{
          cqid: cq_done_args.qid,
          ok: cq_done_result.ok,
          addr: cq_done_result.addr,
          phase: cq_done_result.phase,
          vector: cq_done_result.vector,
          ien: cq_done_result.ien
      };

  assign qop_done = (sq_done_valid && (sq_done_op == SQ_OP_CREATE))
      || (cq_done_valid && (cq_done_op == CQ_OP_CREATE));
  assign qop_rsp_valid_o = qop_done;
  assign qop_rsp_o = (cq_done_valid && (cq_done_op == CQ_OP_CREATE)) ?
      cq_done_result.status : sq_done_result.status;

  assign rb_done = (sq_done_valid && (sq_done_op == SQ_OP_RB))
      || (cq_done_valid && (cq_done_op == CQ_OP_RB));
  assign rb_rsp_valid_o = rb_done || rb_orphan_q;
  always_comb begin
    rb_rsp_o = '0;
    if (cq_done_valid && (cq_done_op == CQ_OP_RB)) begin
      rb_rsp_o = '{rdata: cq_done_result.rdata, err: cq_done_result.rb_err};
    end else if (sq_done_valid && (sq_done_op == SQ_OP_RB)) begin
      rb_rsp_o = '{rdata: sq_done_result.rdata, err: sq_done_result.rb_err};
    end
  end

  // SQ and CQ doorbells enter their pipelines in different cycles, so at
  // most one of them finishes in a cycle.
  assign sq_dberr = sq_done_valid && (sq_done_op == SQ_OP_DB) && sq_done_result.dberr;
  assign cq_dberr = cq_done_valid && (cq_done_op == CQ_OP_DB) && cq_done_result.dberr;
  assign dberr_valid_o = sq_dberr || cq_dberr;
  assign dberr_o = cq_dberr ?
      '{
          reason: cq_done_result.reason,
          cq: 1'b1,
          qid: cq_done_args.qid,
          value: cq_done_args.value
      } :
      '{
          reason: sq_done_result.reason,
          cq: 1'b0,
          qid: sq_done_args.qid,
          value: sq_done_args.value
      };

  // Held request bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qop_busy_q  <= 1'b0;
      rb_busy_q   <= 1'b0;
      rb_orphan_q <= 1'b0;
    end else begin
      if (clr_i || qop_done) begin
        qop_busy_q <= 1'b0;
      end else if (qop_accept) begin
        qop_busy_q <= 1'b1;
      end

      // A clear flushes the pipelines, but the register bus still gets its
      // answer, so an access caught by it is answered with zero.
      rb_orphan_q <= clr_i && rb_busy_q && !rb_done;
      if (clr_i || rb_done || rb_orphan_q) begin
        rb_busy_q <= 1'b0;
      end else if (rb_accept) begin
        rb_busy_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (qop_accept) begin
      qop_q <= qop_i;
    end
    if (rb_accept) begin
      rb_q <= rb_req_i;
    end
  end

  // ------------------------------------------------------------------
  // Drain events
  // ------------------------------------------------------------------
  logic [NUM_Q-1:0] drain_pending_q, drain_pending_d;
  logic  drain_valid_q;
  qid_t  drain_qid_q;
  logic  drain_load;
  logic  drain_found;
  qidx_t drain_pick;

  always_comb begin
    drain_found = 1'b0;
    drain_pick  = '0;
    for (int q = NUM_Q - 1; q >= 0; q--) begin
      if (drain_pending_q[q]) begin
        drain_found = 1'b1;
        drain_pick  = qidx_t'(q);
      end
    end
  end

  assign drain_load = (!drain_valid_q || drain_ready_i) && drain_found;

  always_comb begin
    drain_pending_d = drain_pending_q;
    if (drain_load) begin
      drain_pending_d[drain_pick] = 1'b0;
    end
    if (cq_done_valid && (cq_done_op == CQ_OP_DB) && cq_done_result.drain) begin
      drain_pending_d[cq_done_args.qidx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_pending_q <= '0;
      drain_valid_q   <= 1'b0;
      drain_qid_q     <= '0;
      cq_parked_q     <= '0;
    end else if (clr_i) begin
      drain_pending_q <= '0;
      drain_valid_q   <= 1'b0;
      drain_qid_q     <= '0;
      cq_parked_q     <= '0;
    end else begin
      drain_pending_q <= drain_pending_d;
      if (drain_load) begin
        drain_valid_q <= 1'b1;
        drain_qid_q   <= qid_t'(drain_pick);
      end else if (drain_ready_i) begin
        drain_valid_q <= 1'b0;
      end
      cq_parked_q <= cq_parked_i;
    end
  end

  assign drain_valid_o = drain_valid_q;
  assign drain_qid_o   = drain_qid_q;

  // ------------------------------------------------------------------
  // Pending vector and activity
  // ------------------------------------------------------------------
  logic [NUM_Q-1:0] tag_avail;
  logic [NUM_Q-1:0] wait_tags;

  assign tag_avail = {{(NUM_Q - 1) {io_tag_avail_i}}, admin_tag_avail_i};
  assign sq_pending_o = sq_ready & tag_avail & {NUM_Q{fetch_en_i}};

  // SQs with a grant out take the same gates, so that fetch stop or an empty
  // pool also ends the arbiter's wait for their reply. The admin pool serves
  // only the admin SQ, so while its grant waits an empty pool means that the
  // grant holds the last free tags, and the admin SQ stays waiting until the
  // reply gives back what it did not use.
  assign wait_tags = {{(NUM_Q - 1) {io_tag_avail_i}}, 1'b1};
  assign sq_waiting_o = sq_waiting & wait_tags & {NUM_Q{fetch_en_i}};

  assign busy_o = sq_busy || cq_busy || load_pending_q || (adm_load_i != adm_load_q)
      || qop_busy_q || rb_busy_q || rb_orphan_q || drain_valid_q || (|drain_pending_q)
      || (cq_parked_i != cq_parked_q);

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT(QtabLoadTogether, sq_load_ready == cq_load_ready, clk_i, rst_ni)
  `TN_ASSERT(QtabOneDberr, !(sq_dberr && cq_dberr), clk_i, rst_ni)
  `TN_ASSERT(
      QtabOneQop,
      !(sq_done_valid && sq_done_op == SQ_OP_CREATE && cq_done_valid && cq_done_op == CQ_OP_CREATE),
      clk_i, rst_ni)
  `TN_ASSERT(QtabOneRb,
             !(sq_done_valid && sq_done_op == SQ_OP_RB && cq_done_valid && cq_done_op == CQ_OP_RB),
             clk_i, rst_ni)
  `TN_ASSERT(QtabRbOnlyWhenBusy, !rb_done || rb_busy_q, clk_i, rst_ni)
  `TN_ASSERT(QtabPendingNeedsExists, (sq_pending_o & ~sq_exists) == '0, clk_i, rst_ni)
  `TN_ASSERT(QtabWaitingNotPending, (sq_waiting_o & sq_pending_o) == '0, clk_i, rst_ni)
  `TN_ASSERT_KNOWN(QtabWaitingKnown, sq_waiting_o, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(QtabDrainStable, drain_valid_o, drain_ready_i, drain_qid_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_KNOWN(QtabPendingKnown, sq_pending_o, clk_i, rst_ni)
  `TN_ASSERT_KNOWN_IF(QtabRsvRspKnown, rsv_rsp_valid_o, rsv_rsp_o, clk_i, rst_ni)
  `TN_ASSERT_KNOWN_IF(QtabCqpRspKnown, cqp_rsp_valid_o, cqp_rsp_o, clk_i, rst_ni)

endmodule
