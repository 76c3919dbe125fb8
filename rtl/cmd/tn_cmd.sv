// Command unit
//
// We check every fetched command, run queue creation through tn_qtab, hand
// other admin commands to firmware, and split I/O into 4 KiB chunks that go
// through tn_prp, tn_dma and the back end. Per-tag progress counts finished
// chunks and sends the completion request once the last one is done.
module tn_cmd
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clr_i,
    input  logic                          flr_clr_i,
    input  logic                          ret_i,
    output logic                          busy_o,
    output logic                          idle_o,
    // Only the I/O queue entry sizes are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cc_t                           cc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          dispatch_en_i,
    input  slot_cfg_t                     slot_cfg_i,
    // Fetched entries
    input  logic                          sqe_valid_i,
    output logic                          sqe_ready_o,
    input  sqe_msg_t                      sqe_i,
    // Queue creation
    output logic                          qop_valid_o,
    input  logic                          qop_ready_i,
    output qop_req_t                      qop_o,
    input  logic                          qop_rsp_valid_i,
    input  status_t                       qop_rsp_i,
    // PRP walker
    output logic                          prp_valid_o,
    input  logic                          prp_ready_i,
    output prp_req_t                      prp_o,
    input  logic                          prpc_valid_i,
    output logic                          prpc_ready_o,
    input  prp_chunk_t                    prpc_i,
    output logic                          prp_skip_valid_o,
    input  logic                          prp_skip_ready_i,
    output tag_t                          prp_skip_o,
    // Data mover
    output logic                          dmac_valid_o,
    input  logic                          dmac_ready_i,
    output dma_chunk_t                    dmac_o,
    output logic                          dgo_valid_o,
    input  logic                          dgo_ready_i,
    output dma_go_t                       dgo_o,
    input  logic                          devt_valid_i,
    output logic                          devt_ready_o,
    input  dma_evt_t                      devt_i,
    // Back end
    output logic                          be_desc_valid_o,
    input  logic                          be_desc_ready_i,
    output be_desc_t                      be_desc_o,
    input  logic                          be_rsp_valid_i,
    output logic                          be_rsp_ready_o,
    input  be_rsp_t                       be_rsp_i,
    // Completion
    output logic                          cpl_valid_o,
    input  logic                          cpl_ready_i,
    output cpl_req_t                      cpl_o,
    output logic                          cpl_note_valid_o,
    output seq_t                          cpl_note_seq_o,
    // Abort hook
    input  abort_slot_t [ABORT_SLOTS-1:0] abort_slots_i,
    output logic                          abort_hit_valid_o,
    output abort_hit_t                    abort_hit_o,
    output logic                          cancel_valid_o,
    input  logic                          cancel_ready_i,
    output tag_t                          cancel_o,
    output logic        [        TAG_W:0] held_count_o,
    // Firmware registers
    input  logic                          rb_valid_i,
    output logic                          rb_ready_o,
    input  rb_req_t                       rb_req_i,
    output logic                          rb_rsp_valid_o,
    output rb_rsp_t                       rb_rsp_o,
    output logic                          evt_admin_cmd_o,
    output logic                          evt_xfer_done_o,
    output logic                          evt_mb_refused_o
);

  `include "tn_assert.svh"

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAGS);

  ns_ent_t [NUM_NS-1:0] ns;
  logic [ABORT_SLOTS-1:0] abort_open;
  logic [ABORT_SLOTS-1:0] hit_sent_q;
  logic slot_closing;

  // Decode
  logic dec_busy;
  logic dq_valid, dq_ready;
  dq_ent_t dq;
  logic direct_valid, direct_ready;
  direct_ent_t direct;
  logic mb_valid, mb_ready;
  tag_t mb_tag;
  logic dec_cpl_valid, dec_cpl_ready;
  cpl_src_t dec_cpl;
  logic dec_hit_valid, dec_hit_ready;
  abort_hit_t dec_hit;

  // Mailbox
  logic mbox_busy;
  logic sqe_rd_req, sqe_rd_gnt;
  tag_t sqe_rd_tag;
  logic xr_valid, xr_ready;
  xfer_req_t xr;
  logic xd_resp_valid, xd_resp_ready;
  xfer_done_t xd_resp;
  logic xd_disp_valid, xd_disp_ready;
  xfer_done_t xd_disp;
  logic mbox_cpl_valid, mbox_cpl_ready;
  cpl_src_t mbox_cpl;

  // Context RAM
  logic ctx_re;
  // Small builds have fewer tags than the tag width
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t ctx_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  sqe_t ctx_rdata;
  logic prep_re;
  tag_t prep_raddr;

  // Dispatch
  logic prep_busy;
  logic job_valid, job_ready;
  job_t job;
  logic disp_busy, disp_idle;
  logic slot_avail, slot_take;
  slot_t slot;
  logic swr_valid;
  slot_t swr_slot;
  slot_rec_t swr_rec;
  logic disp_desc_valid, disp_desc_ready;
  be_desc_t disp_desc;
  logic disp_dgo_valid, disp_dgo_ready;
  dma_go_t disp_dgo;
  logic disp_op_valid;
  prog_op_t disp_op;
  logic disp_hit_valid;
  abort_hit_t disp_hit;

  // Direct path
  logic direct_busy, direct_idle;
  logic direct_op_valid, direct_op_ready;
  prog_op_t direct_op;
  logic direct_desc_valid, direct_desc_ready;
  be_desc_t direct_desc;
  logic direct_hit_valid, direct_hit_ready;
  abort_hit_t direct_hit;
  logic dispatch_op_valid, dispatch_op_ready;
  prog_op_t dispatch_op;

  // Progress and responses
  logic prog_busy;
  logic fail_valid;
  tag_t fail_tag;
  logic prog_cpl_valid, prog_cpl_ready;
  cpl_src_t prog_cpl;
  logic resp_busy;
  logic resp_op_valid, resp_op_ready;
  prog_op_t resp_op;
  logic resp_desc_valid, resp_desc_ready;
  be_desc_t resp_desc;
  logic resp_dgo_valid, resp_dgo_ready;
  dma_go_t resp_dgo;
  logic free_valid;
  slot_t free_slot;

  // The back-end response port takes nothing while we are in reset, so its
  // ready waits for a flag that sets on the first clock after reset. The flag
  // clocks itself in, because busy_o is high while it is low.
  logic run_q;
  logic resp_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign be_rsp_ready_o = resp_rsp_ready && run_q;

  // ------------------------------------------------------------------
  // Command context, one SQE per tag
  // ------------------------------------------------------------------
  // Firmware window reads go first and never wait for dispatch, which reads
  // a word again when the window word overwrites it at the RAM output. The
  // RAM registers its ports next to the tiles, so a read returns two cycles
  // after it starts, and the mailbox gets its grant one cycle late to see
  // the word at the time it expects.
  logic sqe_rd_start, sqe_rd_started_q;

  assign sqe_rd_start = sqe_rd_req && !sqe_rd_started_q;
  assign sqe_rd_gnt = sqe_rd_started_q;
  assign ctx_re = sqe_rd_start || prep_re;
  assign ctx_raddr = sqe_rd_start ? sqe_rd_tag : prep_raddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sqe_rd_started_q <= 1'b0;
    end else if (clr_i) begin
      sqe_rd_started_q <= 1'b0;
    end else begin
      sqe_rd_started_q <= sqe_rd_start;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(SQE_W),
      .PORT_REG(1'b1)
  ) u_ctx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (sqe_valid_i && sqe_ready_o),
      .waddr_i(sqe_i.tag[TAG_IDX_W-1:0]),
      .wdata_i(sqe_i.sqe),
      .re_i   (ctx_re),
      .raddr_i(ctx_raddr[TAG_IDX_W-1:0]),
      .rdata_o(ctx_rdata)
  );

  // ------------------------------------------------------------------
  // Decode and mailbox
  // ------------------------------------------------------------------
  tn_cmd_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .iosqes_i       (cc_i.iosqes),
      .iocqes_i       (cc_i.iocqes),
      .ns_i           (ns),
      .sqe_valid_i    (sqe_valid_i),
      .sqe_ready_o    (sqe_ready_o),
      .sqe_i          (sqe_i),
      .abort_slots_i  (abort_slots_i),
      .abort_open_i   (abort_open),
      .hit_valid_o    (dec_hit_valid),
      .hit_ready_i    (dec_hit_ready),
      .hit_o          (dec_hit),
      .dq_valid_o     (dq_valid),
      .dq_ready_i     (dq_ready),
      .dq_o           (dq),
      .direct_valid_o (direct_valid),
      .direct_ready_i (direct_ready),
      .direct_o       (direct),
      .mb_valid_o     (mb_valid),
      .mb_ready_i     (mb_ready),
      .mb_tag_o       (mb_tag),
      .qop_valid_o    (qop_valid_o),
      .qop_ready_i    (qop_ready_i),
      .qop_o          (qop_o),
      .qop_rsp_valid_i(qop_rsp_valid_i),
      .qop_rsp_i      (qop_rsp_i),
      .cpl_valid_o    (dec_cpl_valid),
      .cpl_ready_i    (dec_cpl_ready),
      .cpl_o          (dec_cpl),
      .busy_o         (dec_busy)
  );

  tn_cmd_mbox u_mbox (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .flr_clr_i      (flr_clr_i),
      .rb_valid_i     (rb_valid_i),
      .rb_ready_o     (rb_ready_o),
      .rb_req_i       (rb_req_i),
      .rb_rsp_valid_o (rb_rsp_valid_o),
      .rb_rsp_o       (rb_rsp_o),
      .ns_o           (ns),
      .mb_valid_i     (mb_valid),
      .mb_ready_o     (mb_ready),
      .mb_tag_i       (mb_tag),
      .evt_admin_cmd_o(evt_admin_cmd_o),
      .sqe_rd_req_o   (sqe_rd_req),
      .sqe_rd_tag_o   (sqe_rd_tag),
      .sqe_rd_gnt_i   (sqe_rd_gnt),
      .ctx_rdata_i    (ctx_rdata),
      .xr_valid_o     (xr_valid),
      .xr_ready_i     (xr_ready),
      .xr_o           (xr),
      .xd_a_valid_i   (xd_resp_valid),
      .xd_a_ready_o   (xd_resp_ready),
      .xd_a_i         (xd_resp),
      .xd_b_valid_i   (xd_disp_valid),
      .xd_b_ready_o   (xd_disp_ready),
      .xd_b_i         (xd_disp),
      .evt_xfer_done_o(evt_xfer_done_o),
      .evt_refused_o  (evt_mb_refused_o),
      .cpl_valid_o    (mbox_cpl_valid),
      .cpl_ready_i    (mbox_cpl_ready),
      .cpl_o          (mbox_cpl),
      .held_count_o   (held_count_o),
      .busy_o         (mbox_busy)
  );

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------
  tn_cmd_prep u_prep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .ret_i        (ret_i),
      .dispatch_en_i(dispatch_en_i),
      .dq_valid_i   (dq_valid),
      .dq_ready_o   (dq_ready),
      .dq_i         (dq),
      .xr_valid_i   (xr_valid),
      .xr_ready_o   (xr_ready),
      .xr_i         (xr),
      .ctx_re_o     (prep_re),
      .ctx_raddr_o  (prep_raddr),
      .ctx_rdata_i  (ctx_rdata),
      .ctx_gnt_i    (!sqe_rd_req || sqe_rd_started_q),
      .ctx_lost_i   (sqe_rd_started_q),
      .prp_valid_o  (prp_valid_o),
      .prp_ready_i  (prp_ready_i),
      .prp_o        (prp_o),
      .job_valid_o  (job_valid),
      .job_ready_i  (job_ready),
      .job_o        (job),
      .busy_o       (prep_busy)
  );

  tn_cmd_slots u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .slot_count_i(slot_cfg_i.count),
      .avail_o     (slot_avail),
      .slot_o      (slot),
      .take_i      (slot_take),
      .free_valid_i(free_valid),
      .free_slot_i (free_slot)
  );

  tn_cmd_disp u_disp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .dispatch_en_i   (dispatch_en_i),
      .slot_page_i     (slot_cfg_i.base[BADDR_W-1:PAGE_SHIFT]),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .prpc_valid_i    (prpc_valid_i),
      .prpc_ready_o    (prpc_ready_o),
      .prpc_i          (prpc_i),
      .prp_skip_valid_o(prp_skip_valid_o),
      .prp_skip_ready_i(prp_skip_ready_i),
      .prp_skip_o      (prp_skip_o),
      .slot_avail_i    (slot_avail),
      .slot_i          (slot),
      .slot_take_o     (slot_take),
      .swr_valid_o     (swr_valid),
      .swr_slot_o      (swr_slot),
      .swr_rec_o       (swr_rec),
      .dmac_valid_o    (dmac_valid_o),
      .dmac_ready_i    (dmac_ready_i),
      .dmac_o          (dmac_o),
      .desc_valid_o    (disp_desc_valid),
      .desc_ready_i    (disp_desc_ready),
      .desc_o          (disp_desc),
      .dgo_valid_o     (disp_dgo_valid),
      .dgo_ready_i     (disp_dgo_ready),
      .dgo_o           (disp_dgo),
      .op_valid_o      (disp_op_valid),
      .op_ready_i      (dispatch_op_ready),
      .op_o            (disp_op),
      .fail_valid_i    (fail_valid),
      .fail_tag_i      (fail_tag),
      .xdone_valid_o   (xd_disp_valid),
      .xdone_ready_i   (xd_disp_ready),
      .xdone_o         (xd_disp),
      .abort_slots_i   (abort_slots_i),
      .abort_open_i    (abort_open),
      .hit_valid_o     (disp_hit_valid),
      .hit_o           (disp_hit),
      .cancel_valid_o  (cancel_valid_o),
      .cancel_ready_i  (cancel_ready_i),
      .cancel_o        (cancel_o),
      .busy_o          (disp_busy),
      .idle_o          (disp_idle)
  );

  tn_cmd_direct u_direct (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .dispatch_en_i(dispatch_en_i),
      .cmd_valid_i  (direct_valid),
      .cmd_ready_o  (direct_ready),
      .cmd_i        (direct),
      .op_valid_o   (direct_op_valid),
      .op_ready_i   (direct_op_ready),
      .op_o         (direct_op),
      .desc_valid_o (direct_desc_valid),
      .desc_ready_i (direct_desc_ready),
      .desc_o       (direct_desc),
      .abort_slots_i(abort_slots_i),
      .abort_open_i (abort_open),
      .hit_valid_o  (direct_hit_valid),
      .hit_ready_i  (direct_hit_ready),
      .hit_o        (direct_hit),
      .busy_o       (direct_busy),
      .idle_o       (direct_idle)
  );

  // The sequencer's operations go first. It raises one per job step and
  // never holds the port, so the direct path soon finds a free cycle.
  assign dispatch_op_valid = disp_op_valid || direct_op_valid;
  assign dispatch_op = disp_op_valid ? disp_op : direct_op;
  assign direct_op_ready = dispatch_op_ready && !disp_op_valid;

  // ------------------------------------------------------------------
  // Progress and responses
  // ------------------------------------------------------------------
  tn_cmd_prog u_prog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .ret_i       (ret_i),
      .op_a_valid_i(resp_op_valid),
      .op_a_ready_o(resp_op_ready),
      .op_a_i      (resp_op),
      .op_b_valid_i(dispatch_op_valid),
      .op_b_ready_o(dispatch_op_ready),
      .op_b_i      (dispatch_op),
      .cpl_valid_o (prog_cpl_valid),
      .cpl_ready_i (prog_cpl_ready),
      .cpl_o       (prog_cpl),
      .fail_valid_o(fail_valid),
      .fail_tag_o  (fail_tag),
      .busy_o      (prog_busy)
  );

  tn_cmd_resp u_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .ret_i         (ret_i),
      .dispatch_en_i (dispatch_en_i),
      .swr_valid_i   (swr_valid),
      .swr_slot_i    (swr_slot),
      .swr_rec_i     (swr_rec),
      .be_rsp_valid_i(be_rsp_valid_i && run_q),
      .be_rsp_ready_o(resp_rsp_ready),
      .be_rsp_i      (be_rsp_i),
      .desc_valid_o  (resp_desc_valid),
      .desc_ready_i  (resp_desc_ready),
      .desc_o        (resp_desc),
      .devt_valid_i  (devt_valid_i),
      .devt_ready_o  (devt_ready_o),
      .devt_i        (devt_i),
      .dgo_valid_o   (resp_dgo_valid),
      .dgo_ready_i   (resp_dgo_ready),
      .dgo_o         (resp_dgo),
      .free_valid_o  (free_valid),
      .free_slot_o   (free_slot),
      .op_valid_o    (resp_op_valid),
      .op_ready_i    (resp_op_ready),
      .op_o          (resp_op),
      .xdone_valid_o (xd_resp_valid),
      .xdone_ready_i (xd_resp_ready),
      .xdone_o       (xd_resp),
      .busy_o        (resp_busy)
  );

  // ------------------------------------------------------------------
  // Output arbiters
  // ------------------------------------------------------------------
  // Each keeps its choice while the winner waits, because the losers may
  // raise their valids in the meantime.
  logic [2:0] cpl_req, cpl_grant;
  logic [2:0] cpl_last_q, cpl_lock_q;
  logic cpl_locked_q;
  cpl_src_t cpl_sel;

  assign cpl_req = {mbox_cpl_valid, dec_cpl_valid, prog_cpl_valid};

  always_comb begin
    cpl_grant = '0;
    if (cpl_locked_q) begin
      cpl_grant = cpl_lock_q;
    end else begin
      // Round robin, starting after the last winner
      case (cpl_last_q)
        3'b001:  cpl_grant = cpl_req[1] ? 3'b010 : (cpl_req[2] ? 3'b100 : {2'b00, cpl_req[0]});
        3'b010:  cpl_grant = cpl_req[2] ? 3'b100 : (cpl_req[0] ? 3'b001 : {1'b0, cpl_req[1], 1'b0});
        default: cpl_grant = cpl_req[0] ? 3'b001 : (cpl_req[1] ? 3'b010 : {cpl_req[2], 2'b00});
      endcase
    end
  end

  always_comb begin
    cpl_sel = prog_cpl;
    if (cpl_grant[1]) begin
      cpl_sel = dec_cpl;
    end else if (cpl_grant[2]) begin
      cpl_sel = mbox_cpl;
    end
  end

  assign cpl_valid_o = (cpl_grant != '0);
  assign cpl_o = cpl_sel.cpl;
  assign prog_cpl_ready = cpl_grant[0] && cpl_ready_i;
  assign dec_cpl_ready = cpl_grant[1] && cpl_ready_i;
  assign mbox_cpl_ready = cpl_grant[2] && cpl_ready_i;
  assign cpl_note_valid_o = cpl_valid_o && cpl_ready_i && cpl_sel.io;
  assign cpl_note_seq_o = cpl_sel.seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_locked_q <= 1'b0;
      cpl_lock_q   <= '0;
      cpl_last_q   <= 3'b100;
    end else if (clr_i) begin
      cpl_locked_q <= 1'b0;
      cpl_lock_q   <= '0;
      cpl_last_q   <= 3'b100;
    end else begin
      cpl_locked_q <= cpl_valid_o && !cpl_ready_i;
      cpl_lock_q   <= cpl_grant;
      if (cpl_valid_o && cpl_ready_i) begin
        cpl_last_q <= cpl_grant;
      end
    end
  end

  // Filled write slots go to the back end first because they hold buffer
  // space. The sequencer and the direct path then take turns.
  logic [2:0] desc_req, desc_grant, desc_lock_q;
  logic desc_locked_q, desc_direct_last_q;
  logic desc_show;

  assign desc_req = {direct_desc_valid, disp_desc_valid, resp_desc_valid};

  always_comb begin
    desc_grant = '0;
    if (desc_locked_q) begin
      desc_grant = desc_lock_q;
    end else if (resp_desc_valid) begin
      desc_grant = 3'b001;
    end else if (disp_desc_valid && (!direct_desc_valid || desc_direct_last_q)) begin
      desc_grant = 3'b010;
    end else if (direct_desc_valid) begin
      desc_grant = 3'b100;
    end
  end

  always_comb begin
    be_desc_o = resp_desc;
    if (desc_grant[1]) begin
      be_desc_o = disp_desc;
    end else if (desc_grant[2]) begin
      be_desc_o = direct_desc;
    end
  end

  // Once dispatch stops, only a descriptor already on the port stays there.
  // The ones still held behind it are dropped here, because the reset clears
  // their commands and the cancel-all must cover all that the back end saw.
  assign desc_show = dispatch_en_i || desc_locked_q;
  assign be_desc_valid_o = desc_show && ((desc_grant & desc_req) != '0);
  assign resp_desc_ready = desc_grant[0] && (be_desc_ready_i || !desc_show);
  assign disp_desc_ready = desc_grant[1] && (be_desc_ready_i || !desc_show);
  assign direct_desc_ready = desc_grant[2] && (be_desc_ready_i || !desc_show);

  // Slot-to-host moves
  logic dgo_locked_q, dgo_lock_disp_q;
  logic dgo_pick_disp;

  assign dgo_pick_disp = dgo_locked_q ? dgo_lock_disp_q : !resp_dgo_valid;
  assign dgo_valid_o = dgo_pick_disp ? disp_dgo_valid : resp_dgo_valid;
  assign dgo_o = dgo_pick_disp ? disp_dgo : resp_dgo;
  assign disp_dgo_ready = dgo_pick_disp && dgo_ready_i;
  assign resp_dgo_ready = !dgo_pick_disp && dgo_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_locked_q      <= 1'b0;
      desc_lock_q        <= '0;
      desc_direct_last_q <= 1'b0;
      dgo_locked_q       <= 1'b0;
      dgo_lock_disp_q    <= 1'b0;
    end else if (clr_i) begin
      desc_locked_q      <= 1'b0;
      desc_lock_q        <= '0;
      desc_direct_last_q <= 1'b0;
      dgo_locked_q       <= 1'b0;
      dgo_lock_disp_q    <= 1'b0;
    end else begin
      desc_locked_q <= be_desc_valid_o && !be_desc_ready_i;
      desc_lock_q   <= desc_grant;
      if (be_desc_valid_o && be_desc_ready_i) begin
        desc_direct_last_q <= desc_grant[2];
      end
      dgo_locked_q    <= dgo_valid_o && !dgo_ready_i;
      dgo_lock_disp_q <= dgo_pick_disp;
    end
  end

  // ------------------------------------------------------------------
  // Abort hits
  // ------------------------------------------------------------------
  // A slot takes one hit. It opens again once tn_ctl has closed it.
  always_comb begin
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      abort_open[s] = abort_slots_i[s].valid && !hit_sent_q[s];
    end
  end

  // The sequencer's hit is a pulse that cannot wait, so it goes first
  assign abort_hit_valid_o = disp_hit_valid || direct_hit_valid || dec_hit_valid;
  assign abort_hit_o = disp_hit_valid ? disp_hit : (direct_hit_valid ? direct_hit : dec_hit);
  assign direct_hit_ready = !disp_hit_valid;
  assign dec_hit_ready = !disp_hit_valid && !direct_hit_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_sent_q <= '0;
    end else if (clr_i) begin
      hit_sent_q <= '0;
    end else begin
      for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
        if (!abort_slots_i[s].valid) begin
          hit_sent_q[s] <= 1'b0;
        end else if (abort_hit_valid_o && (32'(abort_hit_o.slot) == s)) begin
          hit_sent_q[s] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Outstanding work and status
  // ------------------------------------------------------------------
  logic [ TAG_W:0] be_out_q;
  logic [SLOT_W:0] dma_out_q;
  logic dma_fill, dma_send;

  // tn_dma owes one event per h2c chunk, after its last piece, and one per
  // dgo, move or drop
  assign dma_fill = dmac_valid_o && dmac_ready_i && dmac_o.h2c && !dmac_o.more;
  assign dma_send = dgo_valid_o && dgo_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_out_q  <= '0;
      dma_out_q <= '0;
    end else if (clr_i) begin
      be_out_q  <= '0;
      dma_out_q <= '0;
    end else begin
      be_out_q <= be_out_q + (TAG_W + 1)'(be_desc_valid_o && be_desc_ready_i)
          - (TAG_W + 1)'(be_rsp_valid_i && be_rsp_ready_o);
      dma_out_q <= dma_out_q + (SLOT_W + 1)'(dma_fill) + (SLOT_W + 1)'(dma_send)
          - (SLOT_W + 1)'(devt_valid_i && devt_ready_o);
    end
  end

  // A closed slot must reopen before it is armed again, so we stay awake
  // until we have seen its valid drop.
  always_comb begin
    slot_closing = 1'b0;
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      slot_closing |= hit_sent_q[s] && !abort_slots_i[s].valid;
    end
  end

  assign busy_o = !run_q || dec_busy || mbox_busy || prep_busy || disp_busy || direct_busy
      || prog_busy || resp_busy || slot_closing;

  assign idle_o = (be_out_q == '0) && (dma_out_q == '0) && disp_idle && direct_idle && !resp_busy
      && !prog_busy && !cpl_valid_o && !prp_valid_o && !qop_valid_o;

  // Checks
  `TN_ASSERT_HANDSHAKE(CmdCplStable, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(CmdDescStable, be_desc_valid_o, be_desc_ready_i, be_desc_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(CmdDgoStable, dgo_valid_o, dgo_ready_i, dgo_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(CmdQopStable, qop_valid_o, qop_ready_i, qop_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(CmdPrpStable, prp_valid_o, prp_ready_i, prp_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(CmdDmacStable, dmac_valid_o, dmac_ready_i, dmac_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(CmdSkipStable, prp_skip_valid_o, prp_skip_ready_i, prp_skip_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_ONEHOT0(CmdCplGrantOneHot, cpl_grant, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CmdDescLockHeld, desc_locked_q, (desc_lock_q & desc_req) != '0, clk_i, rst_ni)
  `TN_ASSERT(CmdOneDispatchHit, !(disp_hit_valid && direct_hit_valid), clk_i, rst_ni)
  `TN_ASSERT_IMPL(CmdBeRspExpected, be_rsp_valid_i, be_out_q != '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CmdDevtExpected, devt_valid_i, dma_out_q != '0, clk_i, rst_ni)
  // One descriptor per slot, plus one per Flush or Write Zeroes
  `TN_ASSERT(CmdBeOutInRange, 32'(be_out_q) <= NUM_SLOTS + NUM_IO_TAGS, clk_i, rst_ni)
  `TN_ASSERT(CmdDmaOutInRange, 32'(dma_out_q) <= NUM_SLOTS, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CmdSqeTagInRange, sqe_valid_i, 32'(sqe_i.tag) < NUM_TAGS, clk_i, rst_ni)
  `TN_ASSERT(CmdOneCtxRead, !(sqe_rd_start && prep_re), clk_i, rst_ni)
  `TN_ASSERT_IMPL(CmdHitOpenSlot, disp_hit_valid, abort_open[disp_hit.slot], clk_i, rst_ni)
  `TN_ASSERT_KNOWN(CmdValidsKnown, {cpl_valid_o, be_desc_valid_o, dmac_valid_o, dgo_valid_o,
                                    prp_valid_o, qop_valid_o, abort_hit_valid_o}, clk_i, rst_ni)

endmodule
