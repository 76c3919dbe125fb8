// Proof harness for tn_cq: tags, completions and a free tn_qtab that keeps
// the channel rules
module tn_cq_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic cpl_en_i,

    input logic      sqe_valid_i,
    input sqe_msg_t  sqe_i,
    input logic      cpl_valid_i,
    input cpl_req_t  cpl_i,
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,

    input logic  cqp_ready_i,
    input logic  cqp_rsp_valid_i,
    input logic  cqp_ok_i,
    input logic  cqp_phase_i,
    input logic  sqh_ready_i,
    input logic  sqh_rsp_valid_i,
    input qptr_t sqh_head_i,
    input logic  drain_valid_i,
    input qid_t  drain_qid_i,
    input logic  hwr_ready_i,
    input logic  hwrb_ready_i,
    input logic  tag_free_ready_i,
    input logic  irq_ready_i,

    input vec_t [NUM_Q-1:0] cq_vector_i,
    input logic [NUM_Q-1:0] cq_ien_i
);

  localparam int unsigned QIDX_W = $clog2(NUM_Q);
  localparam int unsigned OPEN_MAX = 4;
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX + 1);

  // Outputs of the unit
  logic busy, idle;
  logic cpl_ready;
  logic cqp_valid;
  cqp_req_t cqp;
  logic sqh_valid;
  sqh_req_t sqh;
  logic drain_ready;
  logic [NUM_Q-1:0] cq_parked;
  logic [TAG_W:0] parked_count;
  logic hwr_valid, hwrb_valid;
  hwr_req_t hwr;
  hwr_beat_t hwrb;
  logic tag_free_valid;
  tag_t tag_free;
  logic irq_valid;
  vec_t irq_vec;

  // Per-CQ vector and IEN stay fixed
  tn_fv_const #(NUM_Q * (VEC_W + 1)) u_const_cq (
      .clk_i  (clk_i),
      .value_i({cq_vector_i, cq_ien_i})
  );

  // Post requests waiting for their answer, in order
  qid_t [OPEN_MAX-1:0] post_open_q;
  logic [OPEN_W-1:0] post_cnt_q;
  logic [NUM_Q-1:0] waiting_q;
  logic [NUM_Q-1:0][11:0] slot_q;
  qid_t [OPEN_MAX-1:0] sqh_open_q;
  logic [OPEN_W-1:0] sqh_cnt_q;
  logic drain_held_q;

  logic cqp_fire, sqh_fire, drain_fire;
  qid_t post_cq;
  cqp_rsp_t cqp_rsp;
  sqh_rsp_t sqh_rsp;

  assign cqp_fire = cqp_valid && cqp_ready_i;
  assign sqh_fire = sqh_valid && sqh_ready_i && !sqh.dec;
  assign drain_fire = drain_valid_i && drain_ready;
  assign post_cq = post_open_q[0];

  assign cqp_rsp = '{
          cqid: post_cq,
          ok: cqp_ok_i,
          addr: {post_cq, 40'd0, slot_q[QIDX_W'(post_cq)], 4'd0},
          phase: cqp_phase_i,
          vector: cq_vector_i[QIDX_W'(post_cq)],
          ien: cq_ien_i[QIDX_W'(post_cq)]
      };
  assign sqh_rsp = '{sqid: sqh_open_q[0], head: sqh_head_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_cnt_q <= '0;
      sqh_cnt_q <= '0;
      waiting_q <= '0;
      slot_q <= '0;
      drain_held_q <= 1'b0;
    end else if (clr_i) begin
      post_cnt_q <= '0;
      sqh_cnt_q <= '0;
      waiting_q <= '0;
      drain_held_q <= 1'b0;
    end else begin
      post_cnt_q <= post_cnt_q + OPEN_W'(cqp_fire) - OPEN_W'(cqp_rsp_valid_i);
      sqh_cnt_q <= sqh_cnt_q + OPEN_W'(sqh_fire) - OPEN_W'(sqh_rsp_valid_i);
      drain_held_q <= drain_valid_i && !drain_ready;
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        if (cqp_rsp_valid_i && QIDX_W'(post_cq) == QIDX_W'(q)) begin
          if (cqp_ok_i) begin
            slot_q[q] <= slot_q[q] + 1'b1;
          end else begin
            waiting_q[q] <= 1'b1;
          end
        end
        if (drain_valid_i && !drain_held_q && QIDX_W'(drain_qid_i) == QIDX_W'(q)) begin
          waiting_q[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cqp_rsp_valid_i) begin
      for (int unsigned i = 0; i < OPEN_MAX - 1; i++) begin
        post_open_q[i] <= post_open_q[i+1];
      end
    end
    if (cqp_fire) begin
      post_open_q[cqp_rsp_valid_i?post_cnt_q-1'b1 : post_cnt_q] <= cqp.cqid;
    end
    if (sqh_rsp_valid_i) begin
      for (int unsigned i = 0; i < OPEN_MAX - 1; i++) begin
        sqh_open_q[i] <= sqh_open_q[i+1];
      end
    end
    if (sqh_fire) begin
      sqh_open_q[sqh_rsp_valid_i?sqh_cnt_q-1'b1 : sqh_cnt_q] <= sqh.sqid;
    end
  end

  tn_cq u_cq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .ret_i           (1'b0),
      .busy_o          (busy),
      .idle_o          (idle),
      .cpl_en_i        (cpl_en_i),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl_i),
      .cinfo_valid_i   (cinfo_valid_i),
      .cinfo_i         (cinfo_i),
      .cqp_valid_o     (cqp_valid),
      .cqp_ready_i     (cqp_ready_i),
      .cqp_o           (cqp),
      .cqp_rsp_valid_i (cqp_rsp_valid_i),
      .cqp_rsp_i       (cqp_rsp),
      .sqh_valid_o     (sqh_valid),
      .sqh_ready_i     (sqh_ready_i),
      .sqh_o           (sqh),
      .sqh_rsp_valid_i (sqh_rsp_valid_i),
      .sqh_rsp_i       (sqh_rsp),
      .drain_valid_i   (drain_valid_i),
      .drain_ready_o   (drain_ready),
      .drain_qid_i     (drain_qid_i),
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

  // Tag channels, with the tag_free rule ours and the others assumed
  tn_tag_life_chk #(
      .SQF_OWN(1'b0),
      .CMD_OWN(1'b0),
      .CQ_OWN (1'b1)
  ) u_life (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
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

  tn_cpl_once_chk u_chk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_ready_i     (cpl_ready),
      .cpl_i           (cpl_i),
      .cinfo_valid_i   (cinfo_valid_i),
      .cinfo_i         (cinfo_i),
      .cqp_rsp_valid_i (cqp_rsp_valid_i),
      .cqp_rsp_i       (cqp_rsp),
      .hwr_valid_i     (hwr_valid),
      .hwr_ready_i     (hwr_ready_i),
      .hwr_i           (hwr),
      .hwrb_valid_i    (hwrb_valid),
      .hwrb_ready_i    (hwrb_ready_i),
      .hwrb_i          (hwrb),
      .tag_free_valid_i(tag_free_valid),
      .tag_free_ready_i(tag_free_ready_i),
      .tag_free_i      (tag_free),
      .irq_valid_i     (irq_valid),
      .irq_ready_i     (irq_ready_i),
      .irq_i           (irq_vec)
  );

  tn_fv_hold #($bits(
      cpl_req_t
  )) u_hold_cpl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(cpl_valid_i),
      .ready_i(cpl_ready),
      .data_i (cpl_i)
  );
  tn_fv_hold #($bits(
      qid_t
  )) u_hold_drain (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(drain_valid_i),
      .ready_i(drain_ready),
      .data_i (drain_qid_i)
  );

  // tn_hif takes beats only for a request it has already taken
  tn_fv_hwr_sink u_sink (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .hwr_valid_i (hwr_valid),
      .hwr_ready_i (hwr_ready_i),
      .hwr_i       (hwr),
      .hwrb_valid_i(hwrb_valid),
      .hwrb_ready_i(hwrb_ready_i)
  );

  // Uses of each tag, which go into the CID above the tag number
  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned USE_W = 3;

  logic [NUM_TAGS-1:0][USE_W-1:0] use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else if (cinfo_valid_i && 32'(cinfo_i.tag) < NUM_TAGS) begin
      use_q[TIDX_W'(cinfo_i.tag)] <= use_q[TIDX_W'(cinfo_i.tag)] + 1'b1;
    end
  end

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
      // CIDs kept unique among commands in flight by the tag and its use
      // count. A tag alone is not enough, because tn_cq can return a tag once
      // tn_hif has taken its CQE request and before the CQE beat, and tn_sqf
      // can hand it out again while that beat waits.
      assume (!cinfo_valid_i || (32'(cinfo_i.info.sqid) < NUM_Q && 32'(cinfo_i.info.cqid) < NUM_Q
          && cinfo_i.info.cid == cid_t'({use_q[TIDX_W'(cinfo_i.tag)], TIDX_W'(cinfo_i.tag)})));

      // Queue table answers in order, one cycle or more after the request
      assume (!cqp_ready_i || post_cnt_q < OPEN_W'(OPEN_MAX));
      assume (!cqp_rsp_valid_i || post_cnt_q != '0);
      assume (!sqh_ready_i || sqh_cnt_q < OPEN_W'(OPEN_MAX));
      assume (!sqh_rsp_valid_i || sqh_cnt_q != '0);
      assume (!drain_valid_i || (32'(drain_qid_i) < NUM_Q
          && (drain_held_q || waiting_q[QIDX_W'(drain_qid_i)])));
      assume (!clr_i || (!cpl_valid_i && !cinfo_valid_i && !sqe_valid_i && !drain_valid_i));
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        assume (32'(cq_vector_i[q]) < NUM_VEC);
      end
    end
  end

endmodule
