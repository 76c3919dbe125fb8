// Proof harness for tn_qtab: free doorbells, posts, creations and firmware
module tn_qtab_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic rdy_i,
    input logic fetch_en_i,

    input logic    db_valid_i,
    input db_evt_t db_i,

    input logic   adm_load_i,
    input aqa_t   aqa_i,
    input haddr_t asq_i,
    input haddr_t acq_i,

    input logic [NUM_Q-1:0] grant_set_vec_i,
    input logic             admin_tag_avail_i,
    input logic             io_tag_avail_i,

    input logic     rsv_valid_i,
    input rsv_req_t rsv_i,
    input logic     fdone_valid_i,
    input fdone_t   fdone_i,

    input logic     qop_valid_i,
    input qop_req_t qop_i,

    input logic     cqp_valid_i,
    input cqp_req_t cqp_i,
    input logic     sqh_valid_i,
    input sqh_req_t sqh_i,

    input logic             drain_ready_i,
    input logic [NUM_Q-1:0] cq_parked_i,

    input logic    rb_valid_i,
    input rb_req_t rb_req_i
);

  localparam int unsigned SIZE_MAX = 4;
  localparam int unsigned BASE_FREE_BITS = 13;

  // Outputs of the unit
  logic db_ready, dberr_valid, adm_load_done;
  dberr_t dberr;
  logic [NUM_Q-1:0] sq_pending, sq_waiting;
  prio_e [NUM_Q-1:0] sq_prio;
  logic rsv_ready, rsv_rsp_valid, fdone_ready;
  rsv_rsp_t rsv_rsp;
  logic qop_ready, qop_rsp_valid;
  status_t qop_rsp;
  logic cqp_ready, cqp_rsp_valid;
  cqp_rsp_t cqp_rsp;
  logic sqh_ready, sqh_rsp_valid;
  sqh_rsp_t sqh_rsp;
  logic drain_valid;
  qid_t drain_qid;
  logic rb_ready, rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic busy;

  // Admin queue registers hold still, as CC.EN guards them
  tn_fv_const #($bits(
      aqa_t
  ) + 2 * HADDR_W) u_const_adm (
      .clk_i  (clk_i),
      .value_i({aqa_i, asq_i, acq_i})
  );

  // A grant names one SQ that is pending
  logic grant_set;
  qid_t grant_qid;

  always_comb begin
    grant_set = 1'b0;
    grant_qid = '0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (grant_set_vec_i[q] && !grant_set) begin
        grant_set = 1'b1;
        grant_qid = qid_t'(q);
      end
    end
  end

  tn_qtab u_qtab (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .ret_i            (1'b0),
      .busy_o           (busy),
      .rdy_i            (rdy_i),
      .fetch_en_i       (fetch_en_i),
      .db_valid_i       (db_valid_i),
      .db_ready_o       (db_ready),
      .db_i             (db_i),
      .dberr_valid_o    (dberr_valid),
      .dberr_o          (dberr),
      .adm_load_i       (adm_load_i),
      .aqa_i            (aqa_i),
      .asq_i            (asq_i),
      .acq_i            (acq_i),
      .adm_load_done_o  (adm_load_done),
      .sq_pending_o     (sq_pending),
      .sq_waiting_o     (sq_waiting),
      .sq_prio_o        (sq_prio),
      .grant_set_i      (grant_set && sq_pending[grant_qid[$clog2(NUM_Q)-1:0]]),
      .grant_qid_i      (grant_qid),
      .admin_tag_avail_i(admin_tag_avail_i),
      .io_tag_avail_i   (io_tag_avail_i),
      .rsv_valid_i      (rsv_valid_i),
      .rsv_ready_o      (rsv_ready),
      .rsv_i            (rsv_i),
      .rsv_rsp_valid_o  (rsv_rsp_valid),
      .rsv_rsp_o        (rsv_rsp),
      .fdone_valid_i    (fdone_valid_i),
      .fdone_ready_o    (fdone_ready),
      .fdone_i          (fdone_i),
      .qop_valid_i      (qop_valid_i),
      .qop_ready_o      (qop_ready),
      .qop_i            (qop_i),
      .qop_rsp_valid_o  (qop_rsp_valid),
      .qop_rsp_o        (qop_rsp),
      .cqp_valid_i      (cqp_valid_i),
      .cqp_ready_o      (cqp_ready),
      .cqp_i            (cqp_i),
      .cqp_rsp_valid_o  (cqp_rsp_valid),
      .cqp_rsp_o        (cqp_rsp),
      .sqh_valid_i      (sqh_valid_i),
      .sqh_ready_o      (sqh_ready),
      .sqh_i            (sqh_i),
      .sqh_rsp_valid_o  (sqh_rsp_valid),
      .sqh_rsp_o        (sqh_rsp),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready_i),
      .drain_qid_o      (drain_qid),
      .cq_parked_i      (cq_parked_i),
      .rb_valid_i       (rb_valid_i),
      .rb_ready_o       (rb_ready),
      .rb_req_i         (rb_req_i),
      .rb_rsp_valid_o   (rb_rsp_valid),
      .rb_rsp_o         (rb_rsp)
  );

`ifdef TN_FV_RESERVE
  tn_rsv_bound_chk u_rsv_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .rsv_valid_i    (rsv_valid_i),
      .rsv_ready_i    (rsv_ready),
      .rsv_rsp_valid_i(rsv_rsp_valid)
  );

  // Two reserves in flight at most, as tn_sqf sends them
  logic [1:0] rsv_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_open_q <= '0;
    end else if (clr_i) begin
      rsv_open_q <= '0;
    end else begin
      rsv_open_q <= rsv_open_q + 2'(rsv_valid_i && rsv_ready) - 2'(rsv_rsp_valid && rsv_open_q != '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!rsv_valid_i || rsv_open_q < 2'd2);
      assume (!rsv_valid_i || (rsv_i.qid < 8'd8 && rsv_i.max_count <= 4'(MAX_FETCH)));
    end
  end
`else
  tn_cq_room_chk u_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .rdy_i          (rdy_i),
      .adm_load_i     (adm_load_i),
      .aqa_i          (aqa_i),
      .acq_i          (acq_i),
      .adm_load_done_i(adm_load_done),
      .db_valid_i     (db_valid_i),
      .db_ready_i     (db_ready),
      .db_i           (db_i),
      .qop_valid_i    (qop_valid_i),
      .qop_ready_i    (qop_ready),
      .qop_i          (qop_i),
      .qop_rsp_valid_i(qop_rsp_valid),
      .qop_rsp_i      (qop_rsp),
      .cqp_valid_i    (cqp_valid_i),
      .cqp_ready_i    (cqp_ready),
      .cqp_i          (cqp_i),
      .cqp_rsp_valid_i(cqp_rsp_valid),
      .cqp_rsp_i      (cqp_rsp),
      .rb_valid_i     (rb_valid_i),
      .rb_ready_i     (rb_ready),
      .rb_req_i       (rb_req_i),
      .rb_rsp_valid_i (rb_rsp_valid)
  );
`endif

  // Channel rules of the senders
  tn_fv_hold #($bits(
      db_evt_t
  )) u_hold_db (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(db_valid_i),
      .ready_i(db_ready),
      .data_i (db_i)
  );
  tn_fv_hold #($bits(
      rsv_req_t
  )) u_hold_rsv (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsv_valid_i),
      .ready_i(rsv_ready),
      .data_i (rsv_i)
  );
  tn_fv_hold #($bits(
      fdone_t
  )) u_hold_fdone (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fdone_valid_i),
      .ready_i(fdone_ready),
      .data_i (fdone_i)
  );
  tn_fv_hold #($bits(
      qop_req_t
  )) u_hold_qop (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qop_valid_i),
      .ready_i(qop_ready),
      .data_i (qop_i)
  );
  tn_fv_hold #($bits(
      cqp_req_t
  )) u_hold_cqp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cqp_valid_i),
      .ready_i(cqp_ready),
      .data_i (cqp_i)
  );
  tn_fv_hold #($bits(
      sqh_req_t
  )) u_hold_sqh (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sqh_valid_i),
      .ready_i(sqh_ready),
      .data_i (sqh_i)
  );
  tn_fv_hold #($bits(
      rb_req_t
  )) u_hold_rb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rb_valid_i),
      .ready_i(rb_ready),
      .data_i (rb_req_i)
  );

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    assume (rst_ni || !adm_load_i);
    assume (rb_req_i.strb == 4'hf);
`ifdef TN_FV_ADMIN_CQ
    // Only the admin load creates a CQ, which leaves depth for wrap and refill
    assume (!rb_valid_i && !qop_valid_i);
`endif
`ifndef TN_FV_RESERVE
    // The SQ side plays no part in a post, so it stays quiet
    assume (!rsv_valid_i && !fdone_valid_i && !sqh_valid_i && grant_set_vec_i == '0);
    assume (!db_valid_i || db_i.cq);
    assume (!qop_valid_i || qop_i.op == QOP_CREATE_CQ);
`endif

    // Queues of up to SIZE_MAX + 1 entries, so that wrap is within reach.
    // Numbers past the last queue stay below 8, values below 2 * SIZE_MAX,
    // and bases keep bit 63 and the bits just above the page free. This
    // keeps every invalid case while the solver sees small words.
    assume (aqa_i.acqs < 12'(SIZE_MAX));
    assume (acq_i[62:BASE_FREE_BITS] == '0);
    assume (!db_valid_i || (db_i.qid < 8'd8 && db_i.value < qptr_t'(2 * SIZE_MAX)));
    assume (!cqp_valid_i || cqp_i.cqid < 8'd8);
    assume (!qop_valid_i || (qop_i.size < qptr_t'(SIZE_MAX) && qop_i.qid < 8'd8
        && qop_i.cqid < 8'd8 && qop_i.base[62:BASE_FREE_BITS] == '0));
    assume (!rb_valid_i || (rb_req_i.addr[15:13] == 3'b011 && rb_req_i.addr[12:8] == '0));
    assume (!rb_valid_i || !rb_req_i.write || rb_req_i.addr[4:2] != 3'd2
        || rb_req_i.wdata < 32'(SIZE_MAX));
    assume (!rb_valid_i || !rb_req_i.write || rb_req_i.addr[4:2] != 3'd0
        || rb_req_i.wdata[31:BASE_FREE_BITS] == '0);
    assume (!rb_valid_i || !rb_req_i.write || rb_req_i.addr[4:2] != 3'd1
        || rb_req_i.wdata[30:0] == '0);
  end

endmodule
