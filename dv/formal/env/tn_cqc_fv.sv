// Proof harness for tn_qtab and tn_cq together: the admin CQ, free
// completions and a host that releases only entries it has seen written
module tn_cqc_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   adm_load_i,
    input aqa_t   aqa_i,
    input haddr_t asq_i,
    input haddr_t acq_i,

    input logic    db_valid_i,
    input db_evt_t db_i,

    input logic      sqe_valid_i,
    input sqe_msg_t  sqe_i,
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,
    input logic      cpl_valid_i,
    input cpl_req_t  cpl_i,

    input logic hwr_ready_i,
    input logic hwrb_ready_i,
    input logic tag_free_ready_i,
    input logic irq_ready_i
);

  localparam int unsigned SIZE_MAX = 4;
  localparam int unsigned BASE_FREE_BITS = 13;

  // Outputs of the units
  logic qtab_busy, cq_busy, cq_idle;
  logic db_ready, dberr_valid, adm_load_done;
  dberr_t dberr;
  logic [NUM_Q-1:0] sq_pending, sq_waiting;
  prio_e [NUM_Q-1:0] sq_prio;
  logic rsv_ready, rsv_rsp_valid, fdone_ready, qop_ready, qop_rsp_valid;
  rsv_rsp_t rsv_rsp;
  status_t qop_rsp;
  logic rb_ready, rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic cpl_ready;
  logic [TAG_W:0] parked_count;
  logic hwr_valid, hwrb_valid;
  hwr_req_t hwr;
  hwr_beat_t hwrb;
  logic tag_free_valid;
  tag_t tag_free;
  logic irq_valid;
  vec_t irq_vec;

  // Channels between the two units
  logic cqp_valid, cqp_ready, cqp_rsp_valid;
  cqp_req_t cqp;
  cqp_rsp_t cqp_rsp;
  logic sqh_valid, sqh_ready, sqh_rsp_valid;
  sqh_req_t sqh;
  sqh_rsp_t sqh_rsp;
  logic drain_valid, drain_ready;
  qid_t drain_qid;
  logic [NUM_Q-1:0] cq_parked;

  tn_fv_const #($bits(aqa_t) + 2 * HADDR_W) u_const_adm (
      .clk_i  (clk_i),
      .value_i({aqa_i, asq_i, acq_i})
  );

  tn_qtab u_qtab (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (1'b0),
      .ret_i            (1'b0),
      .busy_o           (qtab_busy),
      .rdy_i            (1'b1),
      .fetch_en_i       (1'b0),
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
      .grant_set_i      (1'b0),
      .grant_qid_i      ('0),
      .admin_tag_avail_i(1'b1),
      .io_tag_avail_i   (1'b1),
      .rsv_valid_i      (1'b0),
      .rsv_ready_o      (rsv_ready),
      .rsv_i            ('0),
      .rsv_rsp_valid_o  (rsv_rsp_valid),
      .rsv_rsp_o        (rsv_rsp),
      .fdone_valid_i    (1'b0),
      .fdone_ready_o    (fdone_ready),
      .fdone_i          ('0),
      .qop_valid_i      (1'b0),
      .qop_ready_o      (qop_ready),
      .qop_i            ('0),
      .qop_rsp_valid_o  (qop_rsp_valid),
      .qop_rsp_o        (qop_rsp),
      .cqp_valid_i      (cqp_valid),
      .cqp_ready_o      (cqp_ready),
      .cqp_i            (cqp),
      .cqp_rsp_valid_o  (cqp_rsp_valid),
      .cqp_rsp_o        (cqp_rsp),
      .sqh_valid_i      (sqh_valid),
      .sqh_ready_o      (sqh_ready),
      .sqh_i            (sqh),
      .sqh_rsp_valid_o  (sqh_rsp_valid),
      .sqh_rsp_o        (sqh_rsp),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_qid_o      (drain_qid),
      .cq_parked_i      (cq_parked),
      .rb_valid_i       (1'b0),
      .rb_ready_o       (rb_ready),
      .rb_req_i         ('0),
      .rb_rsp_valid_o   (rb_rsp_valid),
      .rb_rsp_o         (rb_rsp)
  );

  tn_cq u_cq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (1'b0),
      .ret_i           (1'b0),
      .busy_o          (cq_busy),
      .idle_o          (cq_idle),
      .cpl_en_i        (1'b1),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl_i),
      .cinfo_valid_i   (cinfo_valid_i),
      .cinfo_i         (cinfo_i),
      .cqp_valid_o     (cqp_valid),
      .cqp_ready_i     (cqp_ready),
      .cqp_o           (cqp),
      .cqp_rsp_valid_i (cqp_rsp_valid),
      .cqp_rsp_i       (cqp_rsp),
      .sqh_valid_o     (sqh_valid),
      .sqh_ready_i     (sqh_ready),
      .sqh_o           (sqh),
      .sqh_rsp_valid_i (sqh_rsp_valid),
      .sqh_rsp_i       (sqh_rsp),
      .drain_valid_i   (drain_valid),
      .drain_ready_o   (drain_ready),
      .drain_qid_i     (drain_qid),
      .cq_parked_o     (cq_parked),
      .parked_count_o  (parked_count),
      .hwr_valid_o     (hwr_valid),
      .hwr_ready_i     (hwr_ready_i),
      .hwr_o           (hwr),
      .hwrb_valid_o    (hwrb_valid),
      .hwrb_ready_i    (hwrb_ready_i),
      .hwrb_o          (hwrb),
      .tag_free_valid_o(tag_free_valid),
      .tag_free_ready_i(tag_free_ready_i),
      .tag_free_o      (tag_free),
      .irq_valid_o     (irq_valid),
      .irq_ready_i     (irq_ready_i),
      .irq_o           (irq_vec)
  );

  logic [SIZE_MAX-1:0] held;
  qptr_t host_head;
  logic tracked;

  tn_cq_slot_chk #(
      .MAX_ENTRIES(SIZE_MAX),
      .ONLY_CQ    (1'b1)
  ) u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .adm_load_i (adm_load_i),
      .aqa_i      (aqa_i),
      .acq_i      (acq_i),
      .db_valid_i (db_valid_i),
      .db_ready_i (db_ready),
      .db_i       (db_i),
      .hwr_valid_i(hwr_valid),
      .hwr_ready_i(hwr_ready_i),
      .hwr_i      (hwr),
      .held_o     (held),
      .head_o     (host_head),
      .tracked_o  (tracked)
  );

  // Tag channels into tn_cq keep the rules of tn_sqf and tn_cmd
  tn_tag_life_chk #(
      .SQF_OWN(1'b0),
      .CMD_OWN(1'b0),
      .CQ_OWN (1'b1)
  ) u_life (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (1'b0),
      .sqe_valid_i     (sqe_valid_i),
      .sqe_ready_i     (1'b1),
      .sqe_i           (sqe_i),
      .cinfo_valid_i   (cinfo_valid_i),
      .cinfo_i         (cinfo_i),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_ready_i     (cpl_ready),
      .cpl_i           (cpl_i),
      .tag_free_valid_i(tag_free_valid),
      .tag_free_ready_i(tag_free_ready_i),
      .tag_free_i      (tag_free)
  );

  tn_fv_hold #($bits(cpl_req_t)) u_hold_cpl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cpl_valid_i),
      .ready_i(cpl_ready),
      .data_i (cpl_i)
  );
  tn_fv_hold #($bits(db_evt_t)) u_hold_db (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(db_valid_i),
      .ready_i(db_ready),
      .data_i (db_i)
  );

  // tn_hif takes beats only for a request it has already taken
  tn_fv_hwr_sink u_sink (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .hwr_valid_i (hwr_valid),
      .hwr_ready_i (hwr_ready_i),
      .hwr_i       (hwr),
      .hwrb_valid_i(hwrb_valid),
      .hwrb_ready_i(hwrb_ready_i)
  );

  // Entries the host may release from its head: written ones, in order
  logic [QPTR_W:0] releasable;

  always_comb begin
    releasable = '0;
    for (int unsigned step = 0; step < SIZE_MAX; step++) begin
      qptr_t slot;
      slot = (32'(host_head) + step > 32'(aqa_i.acqs)) ?
          qptr_t'(32'(host_head) + step - 32'(aqa_i.acqs) - 1) : qptr_t'(32'(host_head) + step);
      if (32'(releasable) == step && step <= 32'(aqa_i.acqs) && held[$clog2(SIZE_MAX)'(slot)]) begin
        releasable = releasable + 1'b1;
      end
    end
  end

  logic [QPTR_W:0] release_count;

  assign release_count = (db_i.value >= host_head) ? (QPTR_W + 1)'(db_i.value - host_head)
      : (QPTR_W + 1)'(db_i.value) + (QPTR_W + 1)'(aqa_i.acqs) + 1'b1 - (QPTR_W + 1)'(host_head);

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // One admin load, as CC.EN rises once
  logic adm_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    adm_seen_q <= adm_seen_q || adm_load_i;
  end

  always_comb begin
    assume (rst_ni || !adm_load_i);
    assume (!adm_seen_q || adm_load_i);
    assume (aqa_i.acqs < 12'(SIZE_MAX));
    assume (acq_i[62:BASE_FREE_BITS] == '0);
    if (rst_ni) begin
      // Admin commands only, with any CID, since no check here reads it
      assume (!cinfo_valid_i || (cinfo_i.info.sqid == '0 && cinfo_i.info.cqid == '0));
      assume (!sqe_valid_i || sqe_i.sqid == '0);

      // Head doorbells of CQ 0 after the load, releasing written entries
      assume (!db_valid_i || (tracked && db_i.cq && db_i.qid == '0
          && db_i.value <= qptr_t'(aqa_i.acqs) && release_count <= releasable));

    end
  end

endmodule
