// Proof harness for tn_cmd: fetched entries, the units behind it, Abort
// slots, and a firmware that programs namespaces and completes what it popped
module tn_cmd_fv
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input cc_t       cc_i,
    input logic      dispatch_en_i,
    input slot_cfg_t slot_cfg_i,

    input logic     sqe_valid_i,
    input sqe_msg_t sqe_i,

    // Peers of the tag channels, driven by the assumptions below
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,
    input logic      tag_free_valid_i,
    input tag_t      tag_free_i,

    input logic    qop_ready_i,
    input logic    qop_rsp_valid_i,
    input status_t qop_rsp_i,

    input logic    prp_ready_i,
    input logic    prpc_valid_i,
    input hseg_t   prpc_seg0_i,
    input hseg_t   prpc_seg1_i,
    input status_t prpc_status_i,
    input logic    prpc_more_i,
    input logic    prp_skip_ready_i,

    input logic     dmac_ready_i,
    input logic     dgo_ready_i,
    input logic     devt_valid_i,
    input slot_t    devt_slot_i,
    input status_t  devt_status_i,
    input logic     be_desc_ready_i,
    input logic     cancel_ready_i,
    input logic     be_rsp_valid_i,
    input logic [1:0] be_rsp_pick_i,
    input status_t  be_rsp_status_i,
    input logic     cpl_ready_i,

    input abort_slot_t [ABORT_SLOTS-1:0] abort_slots_i,

    input logic    rb_valid_i,
    input rb_req_t rb_req_i
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned PRP_OPEN = 2;
  localparam int unsigned BE_OPEN = 4;
  localparam int unsigned SIDX_W = $clog2(NUM_SLOTS);

  // Outputs of the unit
  logic busy, idle, sqe_ready;
  logic qop_valid;
  qop_req_t qop;
  logic prp_valid, prpc_ready, prp_skip_valid;
  prp_req_t prp;
  tag_t prp_skip;
  logic dmac_valid, dgo_valid, devt_ready;
  dma_chunk_t dmac;
  dma_go_t dgo;
  logic be_desc_valid, be_rsp_ready;
  be_desc_t be_desc;
  logic cancel_valid;
  tag_t cancel;
  logic cpl_valid, cpl_note_valid;
  cpl_req_t cpl;
  seq_t cpl_note_seq;
  logic abort_hit_valid;
  abort_hit_t abort_hit;
  logic [TAG_W:0] held_count;
  logic rb_ready, rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic evt_admin_cmd, evt_xfer_done, evt_mb_refused;

  prp_chunk_t prpc;
  dma_evt_t devt;
  be_rsp_t be_rsp;

  // The tag life proof keeps every slot idle to reach its depth
  abort_slot_t [ABORT_SLOTS-1:0] abort_slots;

`ifdef TN_FV_ABORT_IDLE
  assign abort_slots = '0;
`else
  assign abort_slots = abort_slots_i;
`endif

  tn_fv_const #($bits(cc_t) + $bits(slot_cfg_t)) u_const_cfg (
      .clk_i  (clk_i),
      .value_i({cc_i, slot_cfg_i})
  );

  tn_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .flr_clr_i        (1'b0),
      .ret_i            (1'b0),
      .busy_o           (busy),
      .idle_o           (idle),
      .cc_i             (cc_i),
      .dispatch_en_i    (dispatch_en_i),
      .slot_cfg_i       (slot_cfg_i),
      .sqe_valid_i      (sqe_valid_i),
      .sqe_ready_o      (sqe_ready),
      .sqe_i            (sqe_i),
      .qop_valid_o      (qop_valid),
      .qop_ready_i      (qop_ready_i),
      .qop_o            (qop),
      .qop_rsp_valid_i  (qop_rsp_valid_i),
      .qop_rsp_i        (qop_rsp_i),
      .prp_valid_o      (prp_valid),
      .prp_ready_i      (prp_ready_i),
      .prp_o            (prp),
      .prpc_valid_i     (prpc_valid_i),
      .prpc_ready_o     (prpc_ready),
      .prpc_i           (prpc),
      .prp_skip_valid_o (prp_skip_valid),
      .prp_skip_ready_i (prp_skip_ready_i),
      .prp_skip_o       (prp_skip),
      .dmac_valid_o     (dmac_valid),
      .dmac_ready_i     (dmac_ready_i),
      .dmac_o           (dmac),
      .dgo_valid_o      (dgo_valid),
      .dgo_ready_i      (dgo_ready_i),
      .dgo_o            (dgo),
      .devt_valid_i     (devt_valid_i),
      .devt_ready_o     (devt_ready),
      .devt_i           (devt),
      .be_desc_valid_o  (be_desc_valid),
      .be_desc_ready_i  (be_desc_ready_i),
      .be_desc_o        (be_desc),
      .be_rsp_valid_i   (be_rsp_valid_i),
      .be_rsp_ready_o   (be_rsp_ready),
      .be_rsp_i         (be_rsp),
      .cancel_valid_o   (cancel_valid),
      .cancel_ready_i   (cancel_ready_i),
      .cancel_o         (cancel),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready_i),
      .cpl_o            (cpl),
      .cpl_note_valid_o (cpl_note_valid),
      .cpl_note_seq_o   (cpl_note_seq),
      .abort_slots_i    (abort_slots),
      .abort_hit_valid_o(abort_hit_valid),
      .abort_hit_o      (abort_hit),
      .held_count_o     (held_count),
      .rb_valid_i       (rb_valid_i),
      .rb_ready_o       (rb_ready),
      .rb_req_i         (rb_req_i),
      .rb_rsp_valid_o   (rb_rsp_valid),
      .rb_rsp_o         (rb_rsp),
      .evt_admin_cmd_o  (evt_admin_cmd),
      .evt_xfer_done_o  (evt_xfer_done),
      .evt_mb_refused_o (evt_mb_refused)
  );

  // Tag channels, with the cpl rule ours and the others assumed
  tn_tag_life_chk #(
      .SQF_OWN(1'b0),
      .CMD_OWN(1'b1),
      .CQ_OWN (1'b0)
  ) u_life (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .sqe_valid_i     (sqe_valid_i),
      .sqe_ready_i     (sqe_ready),
      .sqe_i           (sqe_i),
      .cinfo_valid_i   (cinfo_valid_i),
      .cinfo_i         (cinfo_i),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_i           (cpl),
      .tag_free_valid_i(tag_free_valid_i),
      .tag_free_ready_i(1'b1),
      .tag_free_i      (tag_free_i)
  );

  // Host writes of a chunk before its command's completion request
  tn_data_cpl_chk u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .dmac_valid_i(dmac_valid),
      .dmac_ready_i(dmac_ready_i),
      .dmac_i      (dmac),
      .dgo_valid_i (dgo_valid),
      .dgo_ready_i (dgo_ready_i),
      .dgo_i       (dgo),
      .devt_valid_i(devt_valid_i),
      .devt_ready_i(devt_ready),
      .devt_i      (devt),
      .cpl_valid_i (cpl_valid),
      .cpl_ready_i (cpl_ready_i),
      .cpl_i       (cpl)
  );

  // Abort hits and cancel-one ours, the slot rules of tn_ctl assumed
  tn_abort_chk #(
      .CTL_OWN(1'b0),
      .CMD_OWN(1'b1),
      .TARGET (1'b0)
  ) u_abort (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .sqe_valid_i   (sqe_valid_i),
      .sqe_ready_i   (sqe_ready),
      .sqe_i         (sqe_i),
      .cpl_valid_i   (cpl_valid),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_i         (cpl),
      .slots_i       (abort_slots),
      .hit_valid_i   (abort_hit_valid),
      .hit_i         (abort_hit),
      .prp_valid_i   (prp_valid),
      .prp_ready_i   (prp_ready_i),
      .prp_i         (prp),
      .dmac_valid_i  (dmac_valid),
      .dmac_ready_i  (dmac_ready_i),
      .dmac_i        (dmac),
      .desc_valid_i  (be_desc_valid),
      .desc_i        (be_desc),
      .cancel_valid_i(cancel_valid),
      .cancel_ready_i(cancel_ready_i),
      .cancel_i      (cancel)
  );

  // Senders hold valid and payload until taken
  tn_fv_hold #($bits(sqe_msg_t)) u_hold_sqe (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(sqe_valid_i),
      .ready_i(sqe_ready),
      .data_i (sqe_i)
  );
  tn_fv_hold #($bits(prp_chunk_t)) u_hold_prpc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(prpc_valid_i),
      .ready_i(prpc_ready),
      .data_i (prpc)
  );
  tn_fv_hold #($bits(dma_evt_t)) u_hold_devt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(devt_valid_i),
      .ready_i(devt_ready),
      .data_i (devt)
  );
  tn_fv_hold #($bits(be_rsp_t)) u_hold_be (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(be_rsp_valid_i),
      .ready_i(be_rsp_ready),
      .data_i (be_rsp)
  );
  tn_fv_hold #($bits(rb_req_t)) u_hold_rb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(rb_valid_i),
      .ready_i(rb_ready),
      .data_i (rb_req_i)
  );

  // PRP walker: the records of each 4 KiB chunk of the head request, in
  // order. An SGL chunk may take several records, with more set on all but
  // its last.
  prp_req_t [PRP_OPEN-1:0] prp_q;
  logic [1:0] prp_cnt_q;
  logic [CHUNK_W:0] prp_sent_q;
  logic prp_skipped_q;
  logic prp_fire, prpc_fire, skip_fire, prpc_last, prpc_bad, prpc_pop, prpc_more;
  logic [CHUNK_W:0] prp_chunks;

  assign prp_fire = prp_valid && prp_ready_i;
  assign prpc_fire = prpc_valid_i && prpc_ready;
  assign skip_fire = prp_skip_valid && prp_skip_ready_i;
  assign prp_chunks = (CHUNK_W + 1)'((prp_q[0].length - 1'b1) >> PAGE_SHIFT) + 1'b1;
  assign prpc_bad = !status_is_ok(prpc_status_i);
  assign prpc_more = prpc_more_i && prp_q[0].sgl && !prp_skipped_q && !prpc_bad;
  assign prpc_last = prp_skipped_q || prpc_bad
      || (!prpc_more && prp_sent_q + 1'b1 == prp_chunks);
  assign prpc_pop = prpc_fire && prpc_last;
  assign prpc = '{
          tag: prp_q[0].tag,
          seg0: prpc_seg0_i,
          seg1: prpc_seg1_i,
          status: prpc_status_i,
          last: prpc_last,
          more: prpc_more
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prp_cnt_q <= '0;
      prp_sent_q <= '0;
      prp_skipped_q <= 1'b0;
    end else if (clr_i) begin
      prp_cnt_q <= '0;
      prp_sent_q <= '0;
      prp_skipped_q <= 1'b0;
    end else begin
      prp_cnt_q <= prp_cnt_q + 2'(prp_fire) - 2'(prpc_pop);
      if (prpc_pop) begin
        prp_sent_q <= '0;
        prp_skipped_q <= 1'b0;
      end else begin
        if (prpc_fire && !prpc_more) begin
          prp_sent_q <= prp_sent_q + 1'b1;
        end
        if (skip_fire) begin
          prp_skipped_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prpc_pop) begin
      prp_q[0] <= prp_q[1];
    end
    if (prp_fire) begin
      prp_q[prpc_pop ? prp_cnt_q - 1'b1 : prp_cnt_q] <= prp;
    end
  end

  // Data mover: an event per filled slot once its last piece is in, and per
  // moved or dropped slot after its dgo. A chunk closed with an error status
  // ends with an error event.
  logic [NUM_SLOTS-1:0] fill_q, fill_bad_q, go_wait_q, sent_q, drop_q;
  logic entering_q;
  slot_t entering_slot_q;
  logic dmac_fire, dgo_fire, devt_fire;
  logic [SIDX_W-1:0] devt_idx;

  assign dmac_fire = dmac_valid && dmac_ready_i;
  assign dgo_fire = dgo_valid && dgo_ready_i;
  assign devt_fire = devt_valid_i && devt_ready;
  assign devt_idx = devt_slot_i[SIDX_W-1:0];
  assign devt = '{
          slot: devt_slot_i,
          h2c: fill_q[devt_idx],
          status: devt_status_i,
          drop: drop_q[devt_idx]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      fill_bad_q <= '0;
      go_wait_q <= '0;
      sent_q <= '0;
      drop_q <= '0;
      entering_q <= 1'b0;
      entering_slot_q <= '0;
    end else if (clr_i) begin
      fill_q <= '0;
      fill_bad_q <= '0;
      go_wait_q <= '0;
      sent_q <= '0;
      drop_q <= '0;
      entering_q <= 1'b0;
      entering_slot_q <= '0;
    end else begin
      if (devt_fire) begin
        fill_q[devt_idx] <= 1'b0;
        sent_q[devt_idx] <= 1'b0;
        drop_q[devt_idx] <= 1'b0;
      end
      if (dgo_fire) begin
        go_wait_q[SIDX_W'(dgo.slot)] <= 1'b0;
        sent_q[SIDX_W'(dgo.slot)] <= 1'b1;
        drop_q[SIDX_W'(dgo.slot)] <= dgo.drop;
      end
      if (dmac_fire) begin
        entering_q <= dmac.more;
        entering_slot_q <= dmac.slot;
        if (!dmac.more) begin
          if (dmac.h2c) begin
            fill_q[SIDX_W'(dmac.slot)] <= 1'b1;
            fill_bad_q[SIDX_W'(dmac.slot)] <= !status_is_ok(dmac.status);
          end else begin
            go_wait_q[SIDX_W'(dmac.slot)] <= 1'b1;
          end
        end
      end
    end
  end

  // Piece rules of tn_cmd: the pieces of a chunk go back to back, and neither
  // a dgo nor a read descriptor names a slot that is still being entered
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      PiecesBackToBack : assert (!dmac_valid || !entering_q || dmac.slot == entering_slot_q);
      GoAfterLastPiece : assert (!dgo_valid || (go_wait_q[SIDX_W'(dgo.slot)]
          && !(entering_q && dgo.slot == entering_slot_q)));
      ReadDescAfterLastPiece : assert (!be_desc_valid || be_desc.op != BE_READ
          || !(entering_q && be_desc.slot == entering_slot_q));
    end
  end

  // Back end: each response echoes one open descriptor
  be_desc_t [BE_OPEN-1:0] be_q;
  logic [BE_OPEN-1:0] be_open_q;
  logic be_desc_fire, be_rsp_fire;
  logic [$clog2(BE_OPEN)-1:0] be_free;

  assign be_desc_fire = be_desc_valid && be_desc_ready_i;
  assign be_rsp_fire = be_rsp_valid_i && be_rsp_ready;
  assign be_rsp = '{
          tag: be_q[be_rsp_pick_i].tag,
          chunk: be_q[be_rsp_pick_i].chunk,
          slot: be_q[be_rsp_pick_i].slot,
          status: be_rsp_status_i
      };

  always_comb begin
    be_free = '0;
    for (int unsigned i = BE_OPEN; i > 0; i--) begin
      if (!be_open_q[i-1]) begin
        be_free = ($clog2(BE_OPEN))'(i - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_open_q <= '0;
    end else if (clr_i) begin
      be_open_q <= '0;
    end else begin
      if (be_rsp_fire) begin
        be_open_q[be_rsp_pick_i] <= 1'b0;
      end
      if (be_desc_fire) begin
        be_open_q[be_free] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (be_desc_fire) begin
      be_q[be_free] <= be_desc;
    end
  end

  // Queue creation, one at a time
  logic qop_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qop_open_q <= 1'b0;
    end else if (clr_i) begin
      qop_open_q <= 1'b0;
    end else if (qop_valid && qop_ready_i) begin
      qop_open_q <= 1'b1;
    end else if (qop_rsp_valid_i) begin
      qop_open_q <= 1'b0;
    end
  end

  // Firmware: namespace writes, mailbox pops, and completions of popped tags
  localparam logic [15:0] MB_POP = 16'h0800;
  localparam logic [15:0] CPL_CTRL = 16'h0828;

  logic rb_open_q;
  rb_req_t rb_q;
  logic [ADMIN_TAGS-1:0] popped_q;
  logic rb_fire;
  logic [ADMIN_IDX_W-1:0] rb_tag_idx;

  assign rb_fire = rb_valid_i && rb_ready;
  assign rb_tag_idx = rb_q.wdata[ADMIN_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_open_q <= 1'b0;
      popped_q <= '0;
    end else if (clr_i) begin
      rb_open_q <= 1'b0;
      popped_q <= '0;
    end else begin
      if (rb_fire) begin
        rb_open_q <= 1'b1;
      end else if (rb_rsp_valid) begin
        rb_open_q <= 1'b0;
      end
      if (rb_rsp_valid && rb_open_q && !rb_q.write && rb_q.addr[15:0] == MB_POP
          && rb_rsp.rdata[31]) begin
        popped_q[rb_rsp.rdata[ADMIN_IDX_W-1:0]] <= 1'b1;
      end
      if (rb_rsp_valid && rb_open_q && rb_q.write && rb_q.addr[15:0] == CPL_CTRL && !rb_rsp.err) begin
        popped_q[rb_tag_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_fire) begin
      rb_q <= rb_req_i;
    end
  end

`ifdef TN_FV_HIT_TARGET
  // The command of a hit, taken from the stage that sent it, must be one the
  // slot counts, with its SQID and CID. This names the command that the
  // checker's HitForCounted searches for, which spares the solver the search.
  tag_t hit_tag;

  assign hit_tag = u_cmd.disp_hit_valid ? u_cmd.u_disp.job_i.tag
      : (u_cmd.direct_hit_valid ? u_cmd.u_direct.head.tag : u_cmd.u_dec.s4_q.tag);

  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      HitNamesItsCommand : assert (!abort_hit_valid || u_abort.hit_tags[TIDX_W'(hit_tag)]);
    end
  end
`endif

  // Fetch sequence numbers count SQEs from the clear, as tn_sqf gives them
  seq_t seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (clr_i) begin
      seq_q <= '0;
    end else if (sqe_valid_i && sqe_ready) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // A host gives no two I/O commands in flight on one SQ the same CID
  logic cid_free;

  always_comb begin
    cid_free = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      cid_free &= !(u_abort.out_q[t] && u_abort.sqid_q[t] == sqe_i.sqid
          && u_abort.cid_q[t] == sqe_i.sqe[31:16]);
    end
  end

  // Completion sources reached, for the cover run
  logic qop_done_q, fw_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qop_done_q <= 1'b0;
      fw_done_q  <= 1'b0;
    end else begin
      qop_done_q <= qop_done_q || qop_rsp_valid_i;
      fw_done_q  <= fw_done_q || (rb_rsp_valid && rb_open_q && rb_q.write
          && rb_q.addr[15:0] == CPL_CTRL && !rb_rsp.err);
    end
  end

`ifdef TN_FV_ABORT_COVER
  // Abort outcomes: a hit at decode, one that owes a cancel-one, and a slot
  // that closes without a hit although its target was in flight
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      CoverHitAtDecode : cover (u_cmd.dec_hit_valid && u_cmd.dec_hit_ready);
      CoverCancelTaken : cover (cancel_valid && cancel_ready_i);
      CoverMiss : cover ((u_abort.fall & ~u_abort.answered_q & u_abort.target_q) != '0);
    end
  end
`elsif TN_FV_PIECE_COVER
  // SGL pieces: a piece with more taken, a chunk closed by an error record,
  // and a read slot dropped
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      CoverPiece : cover (dmac_fire && dmac.more);
      CoverClosingPiece : cover (dmac_fire && !status_is_ok(dmac.status));
      CoverDrop : cover (dgo_fire && dgo.drop);
    end
  end
`else
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CoverQueueCreated : cover (cpl_valid && cpl_ready_i && qop_done_q);
      CoverFirmwareDone : cover (cpl_valid && cpl_ready_i && fw_done_q);
    end
  end
`endif

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
      assume (32'(slot_cfg_i.count) <= NUM_SLOTS && slot_cfg_i.count != '0);
      assume (!sqe_valid_i || 32'(sqe_i.sqid) < NUM_Q);
`ifndef TN_FV_ABORT_IDLE
      assume (!sqe_valid_i || (sqe_i.seq == seq_q && (sqe_i.sqid == '0 || cid_free)));

      // CIDs below 4 keep the Abort compares small and still give every I/O
      // tag its own SQID and CID, and slots name only the queues there are
      assume (!sqe_valid_i || sqe_i.sqe[31:16] < 16'd4);
      for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
        assume (32'(abort_slots[s].sqid) < NUM_Q && abort_slots[s].cid < 16'd4);
      end
`endif

      assume (!prp_ready_i || prp_cnt_q < 2'(PRP_OPEN));
      assume (!prpc_valid_i || prp_cnt_q != '0);
      assume (!devt_valid_i || (32'(devt_slot_i) < NUM_SLOTS
          && (fill_q[devt_idx] || sent_q[devt_idx])));
      assume (!devt_valid_i || !fill_q[devt_idx] || !fill_bad_q[devt_idx]
          || !status_is_ok(devt_status_i));
      assume (!be_desc_ready_i || !(&be_open_q));
      assume (!be_rsp_valid_i || be_open_q[be_rsp_pick_i]);
      assume (!qop_rsp_valid_i || qop_open_q);
      assume (!qop_ready_i || !qop_open_q);

`ifdef TN_FV_PIECE_COVER
      // The piece covers need only I/O traffic, and a controller that stays
      // enabled keeps the search small
      assume (!clr_i && dispatch_en_i && !qop_rsp_valid_i);
      assume (!sqe_valid_i || sqe_i.sqid != '0);
`endif

      // One register access at a time, to the namespace table or the mailbox
      assume (!rb_valid_i || !rb_open_q);
      assume (!rb_valid_i || rb_req_i.strb == 4'hf);
      assume (!rb_valid_i || rb_req_i.addr[15:9] == 7'd2 || (!rb_req_i.write
          && rb_req_i.addr[15:0] == MB_POP) || (rb_req_i.write && rb_req_i.addr[15:0] == CPL_CTRL
          && 32'(rb_req_i.wdata[TAG_W-1:0]) < ADMIN_TAGS
          && popped_q[rb_req_i.wdata[ADMIN_IDX_W-1:0]]));

      // A clear comes with every peer quiet
      assume (!clr_i || (prp_cnt_q == '0 && be_open_q == '0 && fill_q == '0 && go_wait_q == '0
          && sent_q == '0 && !qop_open_q && !rb_open_q && !sqe_valid_i && !rb_valid_i));
    end
  end

endmodule
