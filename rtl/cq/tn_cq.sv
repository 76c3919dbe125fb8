// Completion unit
//
// A completion request, or the head of a ready park list, is selected in S0,
// gets its completion info in S1 and posts to the queue table CQ pipeline in
// S2 while the SQ head is read alongside. The resolve stage takes the answers
// in order: a post that failed parks, a post that succeeded builds the CQE,
// and once the CQE write request is accepted we free the tag, decrement the
// SQ's outstanding count and pass the vector on.
module tn_cq
  import tn_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clr_i,
    input  logic                  ret_i,
    output logic                  busy_o,
    output logic                  idle_o,
    input  logic                  cpl_en_i,
    input  logic                  cpl_valid_i,
    output logic                  cpl_ready_o,
    input  cpl_req_t              cpl_i,
    input  logic                  cinfo_valid_i,
    input  cinfo_wr_t             cinfo_i,
    output logic                  cqp_valid_o,
    input  logic                  cqp_ready_i,
    output cqp_req_t              cqp_o,
    input  logic                  cqp_rsp_valid_i,
    input  cqp_rsp_t              cqp_rsp_i,
    output logic                  sqh_valid_o,
    input  logic                  sqh_ready_i,
    output sqh_req_t              sqh_o,
    input  logic                  sqh_rsp_valid_i,
    input  sqh_rsp_t              sqh_rsp_i,
    input  logic                  drain_valid_i,
    output logic                  drain_ready_o,
    input  qid_t                  drain_qid_i,
    output logic      [NUM_Q-1:0] cq_parked_o,
    output logic      [  TAG_W:0] parked_count_o,
    output logic                  hwr_valid_o,
    input  logic                  hwr_ready_i,
    output hwr_req_t              hwr_o,
    output logic                  hwrb_valid_o,
    input  logic                  hwrb_ready_i,
    output hwr_beat_t             hwrb_o,
    output logic                  tag_free_valid_o,
    input  logic                  tag_free_ready_i,
    output tag_t                  tag_free_o,
    output logic                  irq_valid_o,
    input  logic                  irq_ready_i,
    output vec_t                  irq_o
);

  `include "tn_assert.svh"

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAGS);
  localparam int unsigned CQ_IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned ATTEMPT_DEPTH = 8;
  localparam int unsigned RELEASE_DEPTH = 4;
  localparam int unsigned ATTEMPT_CNT_W = $clog2(ATTEMPT_DEPTH + 1);
  localparam int unsigned RELEASE_CNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int unsigned CQE_W = 128;

  typedef enum logic [1:0] {
    TRY_FRESH = 2'd0,
    TRY_DRAIN = 2'd1,
    TRY_PARK  = 2'd2
  } try_e;

  typedef struct packed {
    qid_t sqid;
    qid_t cqid;
    cid_t cid;
  } info_t;

  typedef struct packed {
    status_t     status;
    logic [31:0] dw0;
  } record_t;

  typedef struct packed {
    try_e    kind;
    tag_t    tag;
    info_t   info;
    record_t record;
  } attempt_t;

  typedef struct packed {
    tag_t tag;
    qid_t sqid;
    vec_t vector;
    logic ien;
  } release_t;

  // ------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------
  // S0 select
  logic fresh_valid;
  logic s1_free;
  logic take_fresh;
  logic take_drain;
  logic prefer_drain_q, prefer_drain_d;

  // S1 completion info
  logic s1_valid_q;
  logic s1_drain_q;
  tag_t s1_tag_q;
  record_t s1_record_q;
  info_t info_rdata;
  record_t park_rdata;
  attempt_t s1_attempt;
  logic s1_move;

  // S2 post and head read
  logic s2_valid_q;
  attempt_t s2_q;
  logic s2_cqp_done_q;
  logic s2_sqh_done_q;
  logic s2_post;
  logic s2_room;
  logic s2_retire;
  logic cqp_hs;

  // SQ head channel
  logic sel_read;
  logic sel_dec;
  logic lock_read_q;
  logic lock_dec_q;
  logic read_pending;
  logic dec_pending;
  logic load_read;
  logic load_dec;
  logic prefer_dec_q;

  // Attempt and response FIFOs
  logic attempt_valid;
  attempt_t attempt_head;
  logic [ATTEMPT_CNT_W-1:0] attempt_count;
  logic attempt_pop;
  logic attempt_ready;
  logic [ATTEMPT_CNT_W-1:0] cqp_fifo_count;
  logic [ATTEMPT_CNT_W-1:0] sqh_fifo_count;
  logic cqp_fifo_valid;
  cqp_rsp_t cqp_fifo_data;
  logic cqp_fifo_ready;
  logic sqh_fifo_valid;
  sqh_rsp_t sqh_fifo_data;
  logic sqh_fifo_ready;
  logic cqp_avail;
  cqp_rsp_t cqp_head;
  logic sqh_avail;
  qptr_t sqhd;

  // Resolve
  logic resolve_post;
  logic resolve_ok;
  logic resolve_take;
  logic take_rsp;
  logic append_valid;
  logic unlink_valid;
  logic fail_valid;
  logic out_load;

  // Output stage
  logic out_valid_q;
  logic out_req_done_q;
  logic out_beat_done_q;
  haddr_t out_addr_q;
  logic [CQE_W-1:0] out_cqe_q;
  release_t out_release_q;
  logic [CQE_W-1:0] cqe;
  logic hwr_hs;
  logic hwrb_hs;
  logic out_retire;
  logic out_free;

  // Release after the CQE write request
  logic release_valid;
  release_t release_head;
  logic [RELEASE_CNT_W-1:0] release_count;
  logic release_ready;
  logic release_pop;
  logic free_done_q;
  logic irq_done_q;
  logic dec_done_q;
  logic irq_up_q;
  logic irq_skip;
  logic free_hs;
  logic irq_hs;

  // Park lists
  logic pick_valid;
  tag_t pick_tag;
  logic [$bits(record_t)-1:0] park_record;
  logic [NUM_Q-1:0] parked;
  logic park_busy;
  logic park_idle;

  // Counts of requests waiting for an answer
  logic [ATTEMPT_CNT_W-1:0] cqp_wait_q;
  logic [ATTEMPT_CNT_W-1:0] sqh_wait_q;

  // ------------------------------------------------------------------
  // Completion info RAM, written by tag from fetch
  // ------------------------------------------------------------------
  tn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(info_t))
  ) u_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (cinfo_valid_i),
      .waddr_i(TAG_IDX_W'(cinfo_i.tag)),
      .wdata_i({cinfo_i.info.sqid, cinfo_i.info.cqid, cinfo_i.info.cid}),
      .re_i   (take_fresh || take_drain),
      .raddr_i(TAG_IDX_W'(take_drain ? pick_tag : cpl_i.tag)),
      .rdata_o(info_rdata)
  );

  // ------------------------------------------------------------------
  // S0 select: a fresh completion or a drain, alternating when both wait
  // ------------------------------------------------------------------
  assign fresh_valid = cpl_valid_i && cpl_en_i;
  assign s1_free = !s1_valid_q || s1_move;
  assign take_fresh = s1_free && fresh_valid && !(pick_valid && prefer_drain_q);
  assign take_drain = s1_free && pick_valid && cpl_en_i && (prefer_drain_q || !fresh_valid);

  // Completions are taken and dropped while completions are disabled
  assign cpl_ready_o = !cpl_en_i || (s1_free && !(pick_valid && prefer_drain_q));

  always_comb begin
    prefer_drain_d = prefer_drain_q;
    if (take_fresh && pick_valid) begin
      prefer_drain_d = 1'b1;
    end else if (take_drain && fresh_valid) begin
      prefer_drain_d = 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // S1: completion info and park record arrive
  // ------------------------------------------------------------------
  assign park_rdata = record_t'(park_record);

  always_comb begin
    s1_attempt.tag  = s1_tag_q;
    s1_attempt.info = info_rdata;
    if (s1_drain_q) begin
      s1_attempt.kind   = TRY_DRAIN;
      s1_attempt.record = park_rdata;
    end else begin
      s1_attempt.kind   = parked[info_rdata.cqid[CQ_IDX_W-1:0]] ? TRY_PARK : TRY_FRESH;
      s1_attempt.record = s1_record_q;
    end
  end

  assign s1_move = s1_valid_q && (!s2_valid_q || s2_retire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      prefer_drain_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
      prefer_drain_q <= 1'b0;
    end else begin
      s1_valid_q <= take_fresh || take_drain || (s1_valid_q && !s1_move);
      prefer_drain_q <= prefer_drain_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_fresh || take_drain) begin
      s1_drain_q <= take_drain;
      s1_tag_q <= take_drain ? pick_tag : cpl_i.tag;
      s1_record_q <= '{status: cpl_i.status, dw0: cpl_i.dw0};
    end
  end

  // ------------------------------------------------------------------
  // S2: post and SQ head read. A post is raised only with room in the
  // attempt FIFO, so every answer has a place to wait.
  // ------------------------------------------------------------------
  assign s2_post = (s2_q.kind != TRY_PARK);
  assign s2_room = (attempt_count != ATTEMPT_CNT_W'(ATTEMPT_DEPTH));
  assign cqp_valid_o = s2_valid_q && s2_post && s2_room && !s2_cqp_done_q;
  assign cqp_o = '{cqid: s2_q.info.cqid, drain: (s2_q.kind == TRY_DRAIN)};
  assign cqp_hs = cqp_valid_o && cqp_ready_i;

  assign s2_retire = s2_valid_q && s2_room
      && (!s2_post || ((s2_cqp_done_q || cqp_hs) && (s2_sqh_done_q || load_read)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_cqp_done_q <= 1'b0;
      s2_sqh_done_q <= 1'b0;
    end else if (clr_i) begin
      s2_valid_q <= 1'b0;
      s2_cqp_done_q <= 1'b0;
      s2_sqh_done_q <= 1'b0;
    end else if (s2_retire || !s2_valid_q) begin
      // Nothing new is posted once completions are disabled
      s2_valid_q <= s1_move && cpl_en_i;
      s2_cqp_done_q <= 1'b0;
      s2_sqh_done_q <= 1'b0;
    end else begin
      s2_cqp_done_q <= s2_cqp_done_q || cqp_hs;
      s2_sqh_done_q <= s2_sqh_done_q || load_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_move) begin
      s2_q <= s1_attempt;
    end
  end

  // ------------------------------------------------------------------
  // SQ head channel: head reads from S2 and decrements after the CQE.
  // The read goes out in the same cycle as its post. A source that was
  // presented and not taken stays selected, and both sources hold their
  // payload until taken.
  // ------------------------------------------------------------------
  assign read_pending = s2_valid_q && s2_post && s2_room && !s2_sqh_done_q;
  assign dec_pending = release_valid && !dec_done_q;
  assign sel_read = lock_read_q || (!lock_dec_q && read_pending && (!dec_pending || !prefer_dec_q));
  assign sel_dec = lock_dec_q || (!lock_read_q && dec_pending && (!read_pending || prefer_dec_q));

  assign sqh_valid_o = sel_read || sel_dec;
  assign sqh_o = sel_read ?
      '{sqid: s2_q.info.sqid, dec: 1'b0}
      : '{sqid: release_head.sqid, dec: 1'b1};
  assign load_read = sel_read && sqh_ready_i;
  assign load_dec = sel_dec && sqh_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_read_q  <= 1'b0;
      lock_dec_q   <= 1'b0;
      prefer_dec_q <= 1'b0;
    end else if (clr_i) begin
      lock_read_q  <= 1'b0;
      lock_dec_q   <= 1'b0;
      prefer_dec_q <= 1'b0;
    end else begin
      lock_read_q <= sel_read && !sqh_ready_i;
      lock_dec_q  <= sel_dec && !sqh_ready_i;
      if (load_read) begin
        prefer_dec_q <= 1'b1;
      end else if (load_dec) begin
        prefer_dec_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Attempts in order, with the two answer FIFOs. An answer is used in
  // the cycle it arrives when nothing older is waiting.
  // ------------------------------------------------------------------
  tn_fifo #(
      .WIDTH($bits(attempt_t)),
      .DEPTH(ATTEMPT_DEPTH)
  ) u_attempt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (s2_retire),
      .in_ready_o (attempt_ready),
      .in_data_i  (s2_q),
      .out_valid_o(attempt_valid),
      .out_ready_i(attempt_pop),
      .out_data_o (attempt_head),
      .count_o    (attempt_count)
  );

  tn_fifo #(
      .WIDTH($bits(cqp_rsp_t)),
      .DEPTH(ATTEMPT_DEPTH)
  ) u_cqp_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (cqp_rsp_valid_i && !(take_rsp && !cqp_fifo_valid)),
      .in_ready_o (cqp_fifo_ready),
      .in_data_i  (cqp_rsp_i),
      .out_valid_o(cqp_fifo_valid),
      .out_ready_i(take_rsp && cqp_fifo_valid),
      .out_data_o (cqp_fifo_data),
      .count_o    (cqp_fifo_count)
  );

  tn_fifo #(
      .WIDTH($bits(sqh_rsp_t)),
      .DEPTH(ATTEMPT_DEPTH)
  ) u_sqh_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (sqh_rsp_valid_i && !(take_rsp && !sqh_fifo_valid)),
      .in_ready_o (sqh_fifo_ready),
      .in_data_i  (sqh_rsp_i),
      .out_valid_o(sqh_fifo_valid),
      .out_ready_i(take_rsp && sqh_fifo_valid),
      .out_data_o (sqh_fifo_data),
      .count_o    (sqh_fifo_count)
  );

  assign cqp_avail = cqp_fifo_valid || cqp_rsp_valid_i;
  assign cqp_head = cqp_fifo_valid ? cqp_fifo_data : cqp_rsp_i;
  assign sqh_avail = sqh_fifo_valid || sqh_rsp_valid_i;
  assign sqhd = sqh_fifo_valid ? sqh_fifo_data.head : sqh_rsp_i.head;

  // ------------------------------------------------------------------
  // Resolve
  // ------------------------------------------------------------------
  assign resolve_post = attempt_valid && (attempt_head.kind != TRY_PARK) && cqp_avail && sqh_avail;
  assign resolve_ok = resolve_post && cqp_head.ok;

  // While completions are disabled every attempt is dropped once answered
  assign resolve_take = cpl_en_i
      ? ((attempt_valid && (attempt_head.kind == TRY_PARK)) || (resolve_post && (!cqp_head.ok || out_free)))
      : ((attempt_valid && (attempt_head.kind == TRY_PARK)) || resolve_post);
  assign take_rsp = resolve_take && (attempt_head.kind != TRY_PARK);
  assign attempt_pop = resolve_take;

  assign append_valid = resolve_take && cpl_en_i
      && ((attempt_head.kind == TRY_PARK) || ((attempt_head.kind == TRY_FRESH) && !cqp_head.ok));
  assign unlink_valid = resolve_take && cpl_en_i && (attempt_head.kind == TRY_DRAIN) && cqp_head.ok;
  assign fail_valid = resolve_take && cpl_en_i && (attempt_head.kind == TRY_DRAIN) && !cqp_head.ok;
  assign out_load = resolve_take && cpl_en_i && resolve_ok;

  // CQE layout, NVM Express Base Specification 2.0, section Completion Queue Entry
  assign cqe = {
    attempt_head.record.status,
    cqp_head.phase,
    attempt_head.info.cid,
    16'(attempt_head.info.sqid),
    sqhd,
    32'h0,
    attempt_head.record.dw0
  };

  // ------------------------------------------------------------------
  // Output stage: one 16-byte write on the lane of its address
  // ------------------------------------------------------------------
  assign hwr_hs = hwr_valid_o && hwr_ready_i;
  assign hwrb_hs = hwrb_valid_o && hwrb_ready_i;
  assign out_retire = out_valid_q && (out_req_done_q || hwr_hs) && (out_beat_done_q || hwrb_hs);
  assign out_free = (!out_valid_q || out_retire)
      && (release_count < RELEASE_CNT_W'(RELEASE_DEPTH - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_req_done_q <= 1'b0;
      out_beat_done_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q <= 1'b0;
      out_req_done_q <= 1'b0;
      out_beat_done_q <= 1'b0;
    end else if (out_load || out_retire) begin
      out_valid_q <= out_load;
      out_req_done_q <= 1'b0;
      out_beat_done_q <= 1'b0;
    end else begin
      out_req_done_q  <= out_req_done_q || hwr_hs;
      out_beat_done_q <= out_beat_done_q || hwrb_hs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_addr_q <= cqp_head.addr;
      out_cqe_q <= cqe;
      out_release_q <= '{
          tag: attempt_head.tag,
          sqid: attempt_head.info.sqid,
          vector: cqp_head.vector,
          ien: cqp_head.ien
      };
    end
  end

  assign hwr_valid_o = out_valid_q && !out_req_done_q;
  assign hwr_o = '{addr: out_addr_q, len: '0};
  assign hwrb_valid_o = out_valid_q && !out_beat_done_q;
  assign hwrb_o.data = out_addr_q[4] ? {out_cqe_q, CQE_W'(0)} : {CQE_W'(0), out_cqe_q};
  assign hwrb_o.strb = out_addr_q[4] ? {16'hffff, 16'h0000} : {16'h0000, 16'hffff};
  assign hwrb_o.last = 1'b1;

  // ------------------------------------------------------------------
  // Release: tag free, outstanding decrement and interrupt, each once
  // ------------------------------------------------------------------
  tn_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (hwr_hs),
      .in_ready_o (release_ready),
      .in_data_i  (out_release_q),
      .out_valid_o(release_valid),
      .out_ready_i(release_pop),
      .out_data_o (release_head),
      .count_o    (release_count)
  );

  assign tag_free_valid_o = release_valid && !free_done_q;
  assign tag_free_o = release_head.tag;
  assign free_hs = tag_free_valid_o && tag_free_ready_i;

  // A message not yet raised when completions are disabled is dropped
  assign irq_valid_o = release_valid && release_head.ien && !irq_done_q && (cpl_en_i || irq_up_q);
  assign irq_o = release_head.vector;
  assign irq_hs = irq_valid_o && irq_ready_i;
  assign irq_skip = release_valid && release_head.ien && !irq_done_q && !cpl_en_i && !irq_up_q;

  assign release_pop = release_valid
      && (free_done_q || free_hs)
      && (!release_head.ien || irq_done_q || irq_hs || irq_skip)
      && (dec_done_q || load_dec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_done_q <= 1'b0;
      irq_done_q  <= 1'b0;
      dec_done_q  <= 1'b0;
      irq_up_q    <= 1'b0;
    end else if (clr_i || release_pop) begin
      free_done_q <= 1'b0;
      irq_done_q  <= 1'b0;
      dec_done_q  <= 1'b0;
      irq_up_q    <= 1'b0;
    end else begin
      free_done_q <= free_done_q || free_hs;
      irq_done_q  <= irq_done_q || irq_hs || irq_skip;
      dec_done_q  <= dec_done_q || load_dec;
      irq_up_q    <= irq_valid_o && !irq_ready_i;
    end
  end

  // ------------------------------------------------------------------
  // Park lists and drain picker
  // ------------------------------------------------------------------
  tn_cq_park #(
      .RECORD_W($bits(record_t))
  ) u_park (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .ret_i          (ret_i),
      .cpl_en_i       (cpl_en_i),
      .busy_o         (park_busy),
      .idle_o         (park_idle),
      .drain_valid_i  (drain_valid_i),
      .drain_qid_i    (drain_qid_i),
      .append_valid_i (append_valid),
      .append_cq_i    (attempt_head.info.cqid),
      .append_tag_i   (attempt_head.tag),
      .append_record_i(attempt_head.record),
      .unlink_valid_i (unlink_valid),
      .unlink_cq_i    (attempt_head.info.cqid),
      .unlink_tag_i   (attempt_head.tag),
      .fail_valid_i   (fail_valid),
      .fail_cq_i      (attempt_head.info.cqid),
      .pick_valid_o   (pick_valid),
      .pick_tag_o     (pick_tag),
      .pick_take_i    (take_drain),
      .record_o       (park_record),
      .nonempty_o     (parked),
      .count_o        (parked_count_o)
  );

  // Drain events only set a bit, so they are always taken
  assign drain_ready_o = 1'b1;
  assign cq_parked_o   = parked;

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cqp_wait_q <= '0;
      sqh_wait_q <= '0;
    end else if (clr_i) begin
      cqp_wait_q <= '0;
      sqh_wait_q <= '0;
    end else begin
      cqp_wait_q <= cqp_wait_q + ATTEMPT_CNT_W'(cqp_hs) - ATTEMPT_CNT_W'(cqp_rsp_valid_i);
      sqh_wait_q <= sqh_wait_q + ATTEMPT_CNT_W'(load_read) - ATTEMPT_CNT_W'(sqh_rsp_valid_i);
    end
  end

  // A post waiting for its answer is not work of our own, since the answer
  // wakes the clock. Answers already held in the FIFOs are.
  assign busy_o = s1_valid_q || s2_valid_q || out_valid_q || release_valid
      || cqp_fifo_valid || sqh_fifo_valid || park_busy
      || (attempt_valid && (attempt_head.kind == TRY_PARK));

  assign idle_o = !s1_valid_q && !s2_valid_q && !attempt_valid && !out_valid_q
      && !release_valid && !cqp_fifo_valid && !sqh_fifo_valid && park_idle
      && (cqp_wait_q == '0) && (sqh_wait_q == '0);

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(CqpHandshake, cqp_valid_o, cqp_ready_i, cqp_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(SqhHandshake, sqh_valid_o, sqh_ready_i, sqh_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(HwrHandshake, hwr_valid_o, hwr_ready_i, hwr_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(HwrbHandshake, hwrb_valid_o, hwrb_ready_i, hwrb_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(TagFreeHandshake, tag_free_valid_o, tag_free_ready_i, tag_free_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(IrqHandshake, irq_valid_o, irq_ready_i, irq_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(CqpAnswerExpected, cqp_rsp_valid_i, cqp_wait_q != '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SqhAnswerExpected, sqh_rsp_valid_i, sqh_wait_q != '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CqpFifoRoom, cqp_rsp_valid_i && !(take_rsp && !cqp_fifo_valid), cqp_fifo_ready,
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(SqhFifoRoom, sqh_rsp_valid_i && !(take_rsp && !sqh_fifo_valid), sqh_fifo_ready,
                  clk_i, rst_ni)
  `TN_ASSERT(SqhOneSource, !(sel_read && sel_dec) && !(lock_read_q && lock_dec_q), clk_i, rst_ni)
  `TN_ASSERT_IMPL(SqhLockHeld, lock_read_q || lock_dec_q, lock_read_q ? read_pending : dec_pending,
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReleaseRoom, hwr_hs, release_ready, clk_i, rst_ni)
  `TN_ASSERT_IMPL(AttemptRoom, s2_retire, attempt_ready, clk_i, rst_ni)
  `TN_ASSERT(
      AnswersNotAhead,
      ({1'b0, cqp_fifo_count} <= {1'b0, attempt_count} + (ATTEMPT_CNT_W + 1)'(s2_valid_q)) && ({1'b0, sqh_fifo_count} <= {1'b0, attempt_count} + (ATTEMPT_CNT_W + 1)'(s2_valid_q)),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(AnswerForPost, take_rsp, cqp_avail && sqh_avail, clk_i, rst_ni)
  `TN_ASSERT_IMPL(AnswerMatchesPost, resolve_post, cqp_head.cqid == attempt_head.info.cqid, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(
      HeadMatchesPost, resolve_post,
      sqh_fifo_valid ? (sqh_fifo_data.sqid == attempt_head.info.sqid) : (sqh_rsp_i.sqid == attempt_head.info.sqid),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(CqeOneBeat, out_valid_q, (out_addr_q[3:0] == 4'h0), clk_i, rst_ni)
  `TN_ASSERT(CplTagInRange, !cpl_valid_i || ({1'b0, cpl_i.tag} < (TAG_W + 1)'(NUM_TAGS)), clk_i,
             rst_ni)
  `TN_ASSERT(CinfoTagInRange, !cinfo_valid_i || ({1'b0, cinfo_i.tag} < (TAG_W + 1)'(NUM_TAGS)),
             clk_i, rst_ni)
  `TN_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)
  `TN_ASSERT_KNOWN(IdleKnown, idle_o, clk_i, rst_ni)
  `TN_ASSERT_KNOWN_IF(HwrKnown, hwr_valid_o, hwr_o, clk_i, rst_ni)
  `TN_ASSERT_KNOWN_IF(TagFreeKnown, tag_free_valid_o, tag_free_o, clk_i, rst_ni)
  `TN_COVER(CoverParkWithoutPost, append_valid && (attempt_head.kind == TRY_PARK), clk_i, rst_ni)
  `TN_COVER(CoverDrainFull, fail_valid, clk_i, rst_ni)
  `TN_COVER(CoverDrainPosted, unlink_valid, clk_i, rst_ni)

endmodule
