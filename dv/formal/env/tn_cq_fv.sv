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
  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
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
  tag_t [OPEN_MAX-1:0] post_tag_q;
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

  // On the steady path an entry address carries the tag of its post, which is
  // unique among open posts and spares the induction a copy of each CQ.
  haddr_t post_addr;

`ifdef TN_FV_CQ_STEADY
  assign post_addr = {post_cq, 40'd0, 12'(post_tag_q[0]), 4'd0};
`else
  assign post_addr = {post_cq, 40'd0, slot_q[QIDX_W'(post_cq)], 4'd0};
`endif

  assign cqp_rsp = '{
          cqid: post_cq,
          ok: cqp_ok_i,
          addr: post_addr,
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
        post_tag_q[i]  <= post_tag_q[i+1];
      end
    end
    if (cqp_fire) begin
      post_open_q[cqp_rsp_valid_i?post_cnt_q-1'b1 : post_cnt_q] <= cqp.cqid;
      post_tag_q[cqp_rsp_valid_i?post_cnt_q-1'b1 : post_cnt_q]  <= u_cq.s2_q.tag;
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

  // CIDs the host still has outstanding (info or request in the checker, or
  // a CQE beat still owed), which it may not reuse on the same SQ
  localparam int unsigned ORPHANS = 4;

  logic cid_taken;

  always_comb begin
    cid_taken = 1'b0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      cid_taken |= (u_chk.tag_q[t].state == 2'd1 || u_chk.tag_q[t].state == 2'd2)
          && u_chk.tag_q[t].sqid == cinfo_i.info.sqid && u_chk.tag_q[t].cid == cinfo_i.info.cid;
    end
    for (int unsigned i = 0; i < ORPHANS; i++) begin
      cid_taken |= u_chk.orphan_q[i].valid && u_chk.orphan_q[i].sqid == cinfo_i.info.sqid
          && u_chk.orphan_q[i].cid == cinfo_i.info.cid;
    end
  end

  // Once cpl_en has fallen it stays low until the clear
  logic cpl_en_q;
  logic cpl_off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_en_q  <= 1'b0;
      cpl_off_q <= 1'b0;
    end else begin
      cpl_en_q  <= cpl_en_i;
      cpl_off_q <= !clr_i && (cpl_off_q || (cpl_en_q && !cpl_en_i));
    end
  end

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
      // A CID is free on its SQ again once the host has seen its CQE beat.
      // CIDs are kept below 32, which is enough for every tag and owed beat
      // on one SQ and keeps the compares small.
      assume (!cinfo_valid_i || (32'(cinfo_i.info.sqid) < NUM_Q && 32'(cinfo_i.info.cqid) < NUM_Q
          && cinfo_i.info.cid < 16'd32 && !cid_taken));
      assume (!cpl_off_q || !cpl_en_i);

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

`ifdef TN_FV_CQ_STEADY
  // Steady path: completions stay enabled, there is no clear and every post
  // finds room, so nothing parks and no drain comes
  always_comb begin
    if (rst_ni) begin
      assume (cpl_en_i && !clr_i && cqp_ok_i && !drain_valid_i);
    end
  end

  // The unit's FIFOs and stages, read by hierarchical name
  typedef struct packed {
    logic [1:0]  kind;
    tag_t        tag;
    qid_t        sqid;
    qid_t        cqid;
    cid_t        cid;
    status_t     status;
    logic [31:0] dw0;
  } attempt_t;

  typedef struct packed {
    tag_t tag;
    qid_t sqid;
    vec_t vector;
    logic ien;
  } release_t;

  localparam int unsigned ATTEMPTS = 8;
  localparam int unsigned RELEASES = 4;

  attempt_t [ATTEMPTS-1:0] attempt;
  cqp_rsp_t [ATTEMPTS-1:0] answer;
  release_t [RELEASES-1:0] release_entry;
  attempt_t s2;
  release_t out_release;
  logic [3:0] attempt_count, answer_count, head_count;
  logic [2:0] release_count;

  always_comb begin
    attempt_count = u_cq.u_attempt.count_q;
    answer_count  = u_cq.u_cqp_rsp.count_q;
    head_count    = u_cq.u_sqh_rsp.count_q;
    release_count = u_cq.u_release.count_q;
    s2 = attempt_t'(u_cq.s2_q);
    out_release = release_t'(u_cq.out_release_q);
    for (int unsigned k = 0; k < ATTEMPTS; k++) begin
      attempt[k] = attempt_t'(u_cq.u_attempt.mem_q[3'(u_cq.u_attempt.rptr_q+3'(k))]);
      answer[k]  = u_cq.u_cqp_rsp.mem_q[3'(u_cq.u_cqp_rsp.rptr_q+3'(k))];
    end
    for (int unsigned k = 0; k < RELEASES; k++) begin
      release_entry[k] = release_t'(u_cq.u_release.mem_q[2'(u_cq.u_release.rptr_q+2'(k))]);
    end
  end

  // Checker model per tag
  function automatic logic [1:0] model_state(tag_t tag);
    return u_chk.tag_q[TIDX_W'(tag)].state;
  endfunction

  function automatic logic model_info(tag_t tag, qid_t sqid, qid_t cqid, cid_t cid);
    return 32'(tag) < NUM_TAGS && u_chk.tag_q[TIDX_W'(tag)].sqid == sqid
        && u_chk.tag_q[TIDX_W'(tag)].cqid == cqid && u_chk.tag_q[TIDX_W'(tag)].cid == cid;
  endfunction

  function automatic haddr_t entry_addr(qid_t cqid, tag_t tag);
    return {cqid, 40'd0, 12'(tag), 4'd0};
  endfunction

  // Orphans: at most one, and only for the CQE beat still owed
  logic orphan_any, orphan_ok;
  logic [ORPHANS-1:0] orphan_valid;
  qid_t orphan_sqid, orphan_cqid;
  cid_t orphan_cid;

  always_comb begin
    orphan_any  = 1'b0;
    orphan_sqid = '0;
    orphan_cqid = '0;
    orphan_cid  = '0;
    for (int unsigned i = 0; i < ORPHANS; i++) begin
      orphan_valid[i] = u_chk.orphan_q[i].valid;
      orphan_any |= orphan_valid[i];
      if (orphan_valid[i]) begin
        orphan_sqid = u_chk.orphan_q[i].sqid;
        orphan_cqid = u_chk.orphan_q[i].cqid;
        orphan_cid  = u_chk.orphan_q[i].cid;
      end
    end
    orphan_ok = (orphan_valid & (orphan_valid - 1'b1)) == '0
        && (!orphan_any || (u_cq.out_valid_q && u_cq.out_req_done_q
        && u_cq.out_cqe_q[95:80] == 16'(orphan_sqid) && u_cq.out_cqe_q[111:96] == orphan_cid
        && u_cq.out_addr_q == entry_addr(orphan_cqid, out_release.tag)));
  end

  // Where each tag is: a stage or attempt while its completion is requested,
  // a release entry once its CQE beat is taken
  logic out_owned;
  logic [RELEASES-1:0] release_live, release_of_out;
  logic [NUM_TAGS-1:0][3:0] req_places, cqe_places;
  logic places_ok;

  assign out_owned = u_cq.out_valid_q && !orphan_any;

  always_comb begin
    for (int unsigned k = 0; k < RELEASES; k++) begin
      release_live[k]   = 3'(k) < release_count && !(k == 0 && u_cq.free_done_q);
      release_of_out[k] = 3'(k + 1) == release_count && out_owned && u_cq.out_req_done_q;
    end
    req_places = '0;
    cqe_places = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      req_places[t] += 4'(u_cq.s1_valid_q && u_cq.s1_tag_q == tag_t'(t));
      req_places[t] += 4'(u_cq.s2_valid_q && s2.tag == tag_t'(t));
      req_places[t] += 4'(out_owned && out_release.tag == tag_t'(t));
      for (int unsigned k = 0; k < ATTEMPTS; k++) begin
        req_places[t] += 4'(4'(k) < attempt_count && attempt[k].tag == tag_t'(t));
      end
      for (int unsigned k = 0; k < RELEASES; k++) begin
        cqe_places[t] += 4'(release_live[k] && !release_of_out[k]
            && release_entry[k].tag == tag_t'(t));
      end
    end
    places_ok = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      places_ok &= req_places[t] == 4'(u_chk.tag_q[t].state == 2'd2)
          && cqe_places[t] == 4'(u_chk.tag_q[t].state == 2'd3);
    end
  end

  // Stages agree with the model
  logic stages_ok;
  logic [7:0] stage_part;

  always_comb begin
    stage_part = '1;
    if (u_cq.s1_valid_q) begin
      stage_part[0] &= !u_cq.s1_drain_q && 32'(u_cq.s1_tag_q) < NUM_TAGS
          && u_cq.u_info.g_flop.rdata_q == {u_chk.tag_q[TIDX_W'(u_cq.s1_tag_q)].sqid,
          u_chk.tag_q[TIDX_W'(u_cq.s1_tag_q)].cqid, u_chk.tag_q[TIDX_W'(u_cq.s1_tag_q)].cid};
    end
    if (u_cq.s2_valid_q) begin
      stage_part[1] &= s2.kind == 2'd0 && model_info(s2.tag, s2.sqid, s2.cqid, s2.cid);
    end
    for (int unsigned k = 0; k < ATTEMPTS; k++) begin
      if (4'(k) < attempt_count) begin
        stage_part[2] &= attempt[k].kind == 2'd0 &&
            model_info(attempt[k].tag, attempt[k].sqid, attempt[k].cqid, attempt[k].cid);
      end
    end
    if (out_owned) begin
      stage_part[3] &= 32'(out_release.tag) < NUM_TAGS
          && u_cq.out_cqe_q[95:80] == 16'(u_chk.tag_q[TIDX_W'(out_release.tag)].sqid)
          && u_cq.out_cqe_q[111:96] == u_chk.tag_q[TIDX_W'(out_release.tag)].cid
          && u_cq.out_addr_q == entry_addr(u_chk.tag_q[TIDX_W'(out_release.tag)].cqid,
                                           out_release.tag);
    end
    if (u_cq.out_valid_q) begin
      stage_part[4] &= !u_cq.out_beat_done_q
          && out_release.vector == cq_vector_i[QIDX_W'(u_cq.out_addr_q[63:56])]
          && out_release.ien == cq_ien_i[QIDX_W'(u_cq.out_addr_q[63:56])]
          && 32'(u_cq.out_addr_q[63:56]) < NUM_Q;
    end
    if (u_cq.out_valid_q && u_cq.out_req_done_q && !orphan_any) begin
      stage_part[5] &= release_count != '0 && release_live[release_count-1'b1]
          && release_entry[release_count-1'b1].tag == out_release.tag;
    end
    for (int unsigned k = 0; k < RELEASES; k++) begin
      if (3'(k) < release_count) begin
        stage_part[6] &= 32'(release_entry[k].tag) < NUM_TAGS
            && 32'(release_entry[k].vector) < NUM_VEC;
      end
    end
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (u_chk.tag_q[t].state != 2'd0) begin
        stage_part[7] &= 32'(u_chk.tag_q[t].sqid) < NUM_Q && 32'(u_chk.tag_q[t].cqid) < NUM_Q
            && u_cq.u_info.g_flop.mem_q[t] == {u_chk.tag_q[t].sqid, u_chk.tag_q[t].cqid,
            u_chk.tag_q[t].cid};
      end
    end
    stages_ok = &stage_part;
  end

  // Answers, open posts and the checker's posts follow the attempts in order
  logic posts_ok;
  logic s2_posted, s2_head_read;
  logic [4:0] post_count;
  logic [NUM_TAGS-1:0][3:0] tag_posts, tag_answers;

  assign s2_posted = u_cq.s2_valid_q && u_cq.s2_cqp_done_q;
  assign s2_head_read = u_cq.s2_valid_q && u_cq.s2_sqh_done_q;

  // Posts in the order they were made: the attempts, then S2
  attempt_t [ATTEMPTS+OPEN_MAX-1:0] posted;

  always_comb begin
    for (int unsigned k = 0; k < ATTEMPTS + OPEN_MAX; k++) begin
      posted[k] = (k < ATTEMPTS && 4'(k) < attempt_count) ? attempt[k%ATTEMPTS] : s2;
    end
  end

  always_comb begin
    posts_ok = 4'(post_cnt_q) == u_cq.cqp_wait_q && 4'(sqh_cnt_q) == u_cq.sqh_wait_q
        && attempt_count + 4'(s2_posted) == answer_count + 4'(post_cnt_q)
        && attempt_count + 4'(s2_head_read) == head_count + 4'(sqh_cnt_q)
        && waiting_q == '0 && !drain_held_q
        && 32'(post_cnt_q) <= OPEN_MAX && 32'(sqh_cnt_q) <= OPEN_MAX
        && (!(s2_posted || s2_head_read) || attempt_count < 4'(ATTEMPTS))
        && (!u_cq.out_valid_q || u_cq.out_req_done_q || release_count < 3'(RELEASES - 1));
    for (int unsigned k = 0; k < ATTEMPTS; k++) begin
      if (4'(k) < answer_count) begin
        posts_ok &= answer[k].ok && answer[k].cqid == posted[k].cqid
            && answer[k].addr == entry_addr(posted[k].cqid, posted[k].tag) &&
            answer[k].vector == cq_vector_i[QIDX_W'(posted[k].cqid)] &&
            answer[k].ien == cq_ien_i[QIDX_W'(posted[k].cqid)];
      end
    end
    for (int unsigned j = 0; j < OPEN_MAX; j++) begin
      if (j < 32'(post_cnt_q)) begin
        posts_ok &= post_open_q[j] == posted[32'(answer_count)+j].cqid
            && post_tag_q[j] == posted[32'(answer_count)+j].tag;
      end
    end
    // Every checker post is an answer waiting or the output stage's request,
    // counted per tag since the address carries it
    post_count  = '0;
    tag_posts   = '0;
    tag_answers = '0;
    for (int unsigned p = 0; p < NUM_TAGS; p++) begin
      post_count += 5'(u_chk.post_q[p].valid);
      if (u_chk.post_q[p].valid) begin
        tag_posts[TIDX_W'(u_chk.post_q[p].addr[13:4])] += 4'd1;
        posts_ok &= u_chk.post_q[p].addr[55:14] == '0 && u_chk.post_q[p].addr[3:0] == '0
            && 32'(u_chk.post_q[p].addr[13:4]) < NUM_TAGS
            && u_chk.post_q[p].cqid == u_chk.post_q[p].addr[63:56]
            && u_chk.tag_q[TIDX_W'(u_chk.post_q[p].addr[13:4])].cqid == u_chk.post_q[p].cqid
            && u_chk.post_q[p].vector == cq_vector_i[QIDX_W'(u_chk.post_q[p].cqid)]
            && u_chk.post_q[p].ien == cq_ien_i[QIDX_W'(u_chk.post_q[p].cqid)];
      end
    end
    for (int unsigned k = 0; k < ATTEMPTS; k++) begin
      if (4'(k) < answer_count) begin
        tag_answers[TIDX_W'(posted[k].tag)] += 4'd1;
      end
    end
    if (out_owned && !u_cq.out_req_done_q) begin
      tag_answers[TIDX_W'(out_release.tag)] += 4'd1;
    end
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      posts_ok &= tag_posts[t] == tag_answers[t] && tag_posts[t] <= 4'd1;
    end
    posts_ok &= post_count == 5'(answer_count) + 5'(out_owned && !u_cq.out_req_done_q);
  end

  // CQE request, beat owed and interrupt credits
  logic out_waits, requests_ok;
  logic [NUM_VEC-1:0][TAG_W:0] credit_owed;

  assign out_waits = u_cq.out_valid_q && u_cq.out_req_done_q;

  always_comb begin
    requests_ok = u_chk.req_cnt_q == 3'(out_waits) && u_sink.beats_owed_q == 5'(out_waits)
        && (!u_cq.out_req_done_q || u_cq.out_valid_q)
        && (!out_waits || (u_chk.req_q[0].found && u_chk.req_q[0].hi == u_cq.out_addr_q[4]
        && u_chk.req_q[0].cqid == u_cq.out_addr_q[63:56]));
    credit_owed = '0;
    for (int unsigned k = 0; k < RELEASES; k++) begin
      if (3'(k) < release_count && release_entry[k].ien && !(k == 0 && u_cq.irq_done_q)) begin
        credit_owed[2'(release_entry[k].vector)] += 1'b1;
      end
    end
    for (int unsigned v = 0; v < NUM_VEC; v++) begin
      requests_ok &= u_chk.credit_q[v] == 11'(credit_owed[v]);
    end
  end

  // SQ head channel locks, FIFO pointers, and nothing parked
  logic head_ok;

  assign head_ok = attempt_count <= 4'(ATTEMPTS) && answer_count <= 4'(ATTEMPTS)
      && head_count <= 4'(ATTEMPTS) && release_count <= 3'(RELEASES)
      && u_cq.u_attempt.wptr_q == 3'(u_cq.u_attempt.rptr_q + 3'(attempt_count))
      && u_cq.u_cqp_rsp.wptr_q == 3'(u_cq.u_cqp_rsp.rptr_q + 3'(answer_count))
      && u_cq.u_sqh_rsp.wptr_q == 3'(u_cq.u_sqh_rsp.rptr_q + 3'(head_count))
      && u_cq.u_release.wptr_q == 2'(u_cq.u_release.rptr_q + 2'(release_count))
      && (release_count != '0 || !(u_cq.free_done_q || u_cq.irq_done_q || u_cq.dec_done_q))
      && !(u_cq.lock_read_q && u_cq.lock_dec_q)
      && (!u_cq.lock_read_q || u_cq.read_pending) && (!u_cq.lock_dec_q || u_cq.dec_pending)
      && u_cq.u_park.nonempty_q == '0 && !u_cq.u_park.pick_valid_q && !u_cq.u_park.update_q
      && u_cq.u_park.count_q == '0;

  // Host CIDs unique among commands in flight, and the tag life states match
  logic cids_ok, life_ok;

  always_comb begin
    cids_ok = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      for (int unsigned r = t + 1; r < NUM_TAGS; r++) begin
        if ((u_chk.tag_q[t].state == 2'd1 || u_chk.tag_q[t].state == 2'd2)
            && (u_chk.tag_q[r].state == 2'd1 || u_chk.tag_q[r].state == 2'd2)) begin
          cids_ok &= u_chk.tag_q[t].sqid != u_chk.tag_q[r].sqid
              || u_chk.tag_q[t].cid != u_chk.tag_q[r].cid;
        end
      end
      if ((u_chk.tag_q[t].state == 2'd1 || u_chk.tag_q[t].state == 2'd2) && orphan_any) begin
        cids_ok &= u_chk.tag_q[t].sqid != orphan_sqid || u_chk.tag_q[t].cid != orphan_cid;
      end
    end
    life_ok = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      case (u_life.state_q[t])
        2'd0: begin
          life_ok &= u_life.info_q[t] ? (u_chk.tag_q[t].state == 2'd1
              && u_life.sqid_q[t] == u_chk.tag_q[t].sqid && u_life.cid_q[t] == u_chk.tag_q[t].cid)
              : u_chk.tag_q[t].state == 2'd0;
        end
        2'd1: life_ok &= !u_life.info_q[t] && u_chk.tag_q[t].state == 2'd1;
        2'd2: life_ok &= !u_life.info_q[t] && u_chk.tag_q[t].state[1];
        default: life_ok = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CqeOwedOnce : assert (orphan_ok);
      TagInOnePlace : assert (places_ok);
      StagesMatchModel : assert (stages_ok);
      PostsFollowAttempts : assert (posts_ok);
      RequestMatchesOutput : assert (requests_ok);
      NothingParked : assert (head_ok);
      CidsUnique : assert (cids_ok);
      LifeMatchesModel : assert (life_ok);
    end
  end
`endif

endmodule
