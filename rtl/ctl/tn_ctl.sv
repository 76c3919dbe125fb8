// Controller sequencer: enable, shutdown, controller reset and FLR
//
// An enable checks CC, has tn_qtab load the admin queues and raises
// CSTS.RDY. A controller reset or an FLR stops fetch, dispatch and
// completions at once, cancels back-end work, waits until every unit has
// drained and firmware has acknowledged, and then clears the datapath in one
// cycle. A shutdown stops fetch and waits until everything still in flight
// is parked or held before telling firmware.
module tn_ctl
  import tn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          busy_o,
    // Queue entry sizes are checked at queue creation, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cc_t                           cc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output csts_t                         csts_o,
    input  logic                          flr_req_i,
    output logic                          flr_done_o,
    input  logic                          fatal_i,
    output logic                          clr_o,
    output logic                          flr_clr_o,
    output logic                          rdy_o,
    output logic                          fetch_en_o,
    output logic                          dispatch_en_o,
    output logic                          cpl_en_o,
    output logic                          hrd_en_o,
    output logic                          reset_active_o,
    output logic                          adm_load_o,
    input  logic                          adm_load_done_i,
    output logic                          be_cancel_valid_o,
    input  logic                          be_cancel_ready_i,
    output be_cancel_t                    be_cancel_o,
    input  logic                          be_desc_valid_i,
    input  logic                          be_desc_ready_i,
    input  logic                          cancel_one_valid_i,
    output logic                          cancel_one_ready_o,
    input  tag_t                          cancel_one_tag_i,
    input  logic                          sqf_idle_i,
    input  logic                          cmd_idle_i,
    input  logic                          prp_idle_i,
    input  logic                          dma_idle_i,
    input  logic                          hif_idle_i,
    input  logic                          cq_idle_i,
    input  logic        [        TAG_W:0] tags_inflight_i,
    input  logic        [        TAG_W:0] parked_count_i,
    input  logic        [        TAG_W:0] held_count_i,
    input  logic                          io_fetch_i,
    input  seq_t                          io_fetch_seq_i,
    input  logic                          cpl_note_valid_i,
    input  seq_t                          cpl_note_seq_i,
    output abort_slot_t [ABORT_SLOTS-1:0] abort_slots_o,
    input  logic                          abort_hit_valid_i,
    input  abort_hit_t                    abort_hit_i,
    input  logic                          rb_valid_i,
    output logic                          rb_ready_o,
    // Byte strobes are ignored, every register is written whole
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_req_t                       rb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          rb_rsp_valid_o,
    output rb_rsp_t                       rb_rsp_o,
    output logic                          evt_enabled_o,
    output logic                          evt_reset_quiet_o,
    output logic                          evt_shutdown_quiet_o,
    output logic                          evt_abort_done_o
);

  `include "tn_assert.svh"

  // CTL_STATUS reports these codes
  typedef enum logic [3:0] {
    CTL_OFF          = 4'd0,
    CTL_LOAD         = 4'd1,
    CTL_FAILED       = 4'd2,
    CTL_READY        = 4'd3,
    CTL_SHUT_DRAIN   = 4'd4,
    CTL_SHUT_ACK     = 4'd5,
    CTL_SHUT_DONE    = 4'd6,
    CTL_RESET_CANCEL = 4'd7,
    CTL_RESET_DRAIN  = 4'd8,
    CTL_RESET_ACK    = 4'd9,
    CTL_CLEAR        = 4'd10,
    CTL_FLR_DONE     = 4'd11
  } ctl_state_e;

  localparam int unsigned SETTLE_CYCLES = 2;
  localparam logic [7:0] CTL_PAGE = 8'h01;
  localparam logic [7:0] OFS_STATUS = 8'h00;
  localparam logic [7:0] OFS_ACK = 8'h04;
  localparam logic [7:0] OFS_FATAL = 8'h08;

  ctl_state_e state_q, state_d;
  logic rdy_q;
  logic cfs_q;
  shst_e shst_q;
  logic flr_q;
  logic cancel_q;
  logic cancel_sent_q;
  logic one_shown_q;
  logic all_shown_q;
  logic desc_held_q;
  logic all_ready;
  logic show_all;
  logic all_taken;
  logic abrupt_q;
  logic clr_q;
  logic flr_clr_q;
  logic flr_done_q;
  logic adm_load_q;
  logic evt_enabled_q;
  logic evt_reset_quiet_q;
  logic evt_shutdown_quiet_q;
  logic units_idle_q;
  logic all_parked_q;
  logic [1:0] settle_q;
  logic settled;
  logic reset_req;
  logic cc_good;
  logic abrupt;
  logic enter_reset;
  logic enter_shutdown;
  logic abort_busy;

  logic rb_take;
  logic rb_write;
  logic [7:0] rb_offset;
  logic rb_page_ok;
  logic [1:0] rb_slot;
  logic rb_slot_ok;
  logic ack_reset;
  logic ack_shutdown;
  logic fatal_write;
  logic rsp_valid_q;
  rb_rsp_t rsp_q, rsp_d;

  logic [ABORT_SLOTS-1:0] abort_arm;
  logic [ABORT_SLOTS-1:0] abort_release;
  logic [ABORT_SLOTS-1:0] abort_id_write;
  logic [ABORT_SLOTS-1:0] abort_armed;
  logic [ABORT_SLOTS-1:0] abort_closed;
  logic [ABORT_SLOTS-1:0] abort_aborted;
  logic [ABORT_SLOTS-1:0][31:0] abort_id;

  // Register access decode
  assign rb_take = rb_valid_i && rb_ready_o;
  assign rb_write = rb_req_i.write;
  assign rb_offset = rb_req_i.addr[7:0];
  assign rb_page_ok = (rb_req_i.addr[RB_AW-1:8] == CTL_PAGE);
  assign rb_slot = 2'(rb_offset[7:4] - 4'd1);
  assign rb_slot_ok = (rb_offset[7:4] >= 4'd1) && (rb_offset[7:4] <= 4'(ABORT_SLOTS))
      && !rb_offset[3];

  assign ack_reset = rb_take && rb_write && rb_page_ok && (rb_offset == OFS_ACK)
      && rb_req_i.wdata[0] && (state_q == CTL_RESET_ACK);
  assign ack_shutdown = rb_take && rb_write && rb_page_ok && (rb_offset == OFS_ACK)
      && rb_req_i.wdata[1] && (state_q == CTL_SHUT_ACK);
  assign fatal_write = rb_take && rb_write && rb_page_ok && (rb_offset == OFS_FATAL)
      && rb_req_i.wdata[0];

  always_comb begin
    abort_arm      = '0;
    abort_release  = '0;
    abort_id_write = '0;
    if (rb_take && rb_write && rb_page_ok && rb_slot_ok) begin
      if (!rb_offset[2]) begin
        abort_arm[rb_slot]     = rb_req_i.wdata[0];
        abort_release[rb_slot] = rb_req_i.wdata[1];
      end else begin
        abort_id_write[rb_slot] = 1'b1;
      end
    end
  end

  always_comb begin
    rsp_d.rdata = '0;
    rsp_d.err   = 1'b0;
    if (!rb_page_ok) begin
      rsp_d.err = 1'b1;
    end else if (rb_slot_ok) begin
      if (!rb_offset[2]) begin
        rsp_d.rdata = {29'd0, abort_aborted[rb_slot], abort_closed[rb_slot], abort_armed[rb_slot]};
      end else begin
        rsp_d.rdata = abort_id[rb_slot];
      end
    end else begin
      case (rb_offset)
        OFS_STATUS: begin
          rsp_d.rdata = {26'd0, state_q == CTL_SHUT_ACK, state_q == CTL_RESET_ACK, state_q};
        end
        OFS_ACK, OFS_FATAL: rsp_d.rdata = '0;
        default: rsp_d.err = 1'b1;
      endcase
    end
    if (rb_write) begin
      rsp_d.rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= rb_take;
      if (rb_take) begin
        rsp_q <= rsp_d;
      end
    end
  end

  assign rb_ready_o = !rsp_valid_q;
  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;

  // Drain conditions
  // Held tags wait for an asynchronous event that may never come, and parked
  // completions wait for a host that may have stopped reaping, so neither
  // keeps a shutdown from completing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_idle_q <= 1'b0;
      all_parked_q <= 1'b0;
      settle_q     <= '0;
    end else begin
      units_idle_q <= sqf_idle_i && cmd_idle_i && prp_idle_i && dma_idle_i && hif_idle_i
          && cq_idle_i;
      all_parked_q <= (tags_inflight_i == parked_count_i + held_count_i);
      if (state_d != state_q) begin
        settle_q <= '0;
      end else if (units_idle_q && (all_parked_q || (state_q == CTL_RESET_DRAIN))) begin
        if (!settled) begin
          settle_q <= settle_q + 1'b1;
        end
      end else begin
        settle_q <= '0;
      end
    end
  end

  assign settled = (settle_q == 2'(SETTLE_CYCLES));

  // Sequencer
  assign reset_req = !cc_i.en || flr_req_i;
  assign cc_good = (cc_i.css == 3'd0) && (cc_i.mps == 4'd0) && (cc_i.ams <= 3'd1);
  assign abrupt = cc_i.shn[1];

  always_comb begin
    state_d = state_q;
    case (state_q)
      CTL_OFF: begin
        if (flr_req_i) begin
          state_d = CTL_RESET_CANCEL;
        end else if (cc_i.en) begin
          state_d = cc_good ? CTL_LOAD : CTL_FAILED;
        end
      end
      CTL_LOAD: begin
        if (adm_load_done_i) begin
          state_d = reset_req ? CTL_RESET_CANCEL : CTL_READY;
        end
      end
      CTL_FAILED: begin
        if (reset_req) begin
          state_d = CTL_RESET_CANCEL;
        end
      end
      CTL_READY: begin
        if (reset_req) begin
          state_d = CTL_RESET_CANCEL;
        end else if (cc_i.shn != 2'b00) begin
          state_d = CTL_SHUT_DRAIN;
        end
      end
      CTL_SHUT_DRAIN: begin
        if (reset_req) begin
          state_d = CTL_RESET_CANCEL;
        end else if (settled && !cancel_q) begin
          state_d = CTL_SHUT_ACK;
        end
      end
      CTL_SHUT_ACK: begin
        if (reset_req) begin
          state_d = CTL_RESET_CANCEL;
        end else if (ack_shutdown) begin
          state_d = CTL_SHUT_DONE;
        end
      end
      CTL_SHUT_DONE: begin
        if (reset_req) begin
          state_d = CTL_RESET_CANCEL;
        end
      end
      CTL_RESET_CANCEL: begin
        if (all_taken) begin
          state_d = CTL_RESET_DRAIN;
        end
      end
      CTL_RESET_DRAIN: begin
        if (settled) begin
          state_d = CTL_RESET_ACK;
        end
      end
      CTL_RESET_ACK: begin
        if (ack_reset) begin
          state_d = CTL_CLEAR;
        end
      end
      CTL_CLEAR: begin
        state_d = (flr_q && flr_req_i) ? CTL_FLR_DONE : CTL_OFF;
      end
      CTL_FLR_DONE: begin
        if (!flr_req_i) begin
          state_d = CTL_OFF;
        end
      end
      default: begin
        state_d = CTL_OFF;
      end
    endcase
  end

  assign enter_reset = (state_d == CTL_RESET_CANCEL) && (state_q != CTL_RESET_CANCEL);
  assign enter_shutdown = (state_q == CTL_READY) && (state_d == CTL_SHUT_DRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q              <= CTL_OFF;
      rdy_q                <= 1'b0;
      cfs_q                <= 1'b0;
      shst_q               <= SHST_NORMAL;
      flr_q                <= 1'b0;
      cancel_q             <= 1'b0;
      cancel_sent_q        <= 1'b0;
      abrupt_q             <= 1'b0;
      clr_q                <= 1'b0;
      flr_clr_q            <= 1'b0;
      flr_done_q           <= 1'b0;
      adm_load_q           <= 1'b0;
      evt_enabled_q        <= 1'b0;
      evt_reset_quiet_q    <= 1'b0;
      evt_shutdown_quiet_q <= 1'b0;
    end else begin
      state_q              <= state_d;
      clr_q                <= (state_d == CTL_CLEAR);
      flr_clr_q            <= (state_d == CTL_CLEAR) && flr_q;
      flr_done_q           <= (state_d == CTL_FLR_DONE);
      adm_load_q           <= (state_q == CTL_OFF) && (state_d == CTL_LOAD);
      evt_enabled_q        <= (state_q == CTL_LOAD) && (state_d == CTL_READY);
      evt_reset_quiet_q    <= (state_q == CTL_RESET_DRAIN) && (state_d == CTL_RESET_ACK);
      evt_shutdown_quiet_q <= (state_q == CTL_SHUT_DRAIN) && (state_d == CTL_SHUT_ACK);

      // Ready
      if (state_q == CTL_CLEAR) begin
        rdy_q <= 1'b0;
      end else if ((state_q == CTL_LOAD) && (state_d == CTL_READY)) begin
        rdy_q <= 1'b1;
      end

      // Fatal status
      if (state_q == CTL_CLEAR) begin
        cfs_q <= 1'b0;
      end else if (fatal_i || fatal_write || (state_d == CTL_FAILED)) begin
        cfs_q <= 1'b1;
      end

      // Shutdown status
      if (state_q == CTL_CLEAR) begin
        shst_q <= SHST_NORMAL;
      end else if (enter_shutdown) begin
        shst_q <= SHST_OCCURING;
      end else if (ack_shutdown) begin
        shst_q <= SHST_COMPLETE;
      end

      // FLR seen during this reset
      if (state_q == CTL_CLEAR) begin
        flr_q <= 1'b0;
      end else if (flr_req_i && ((state_d == CTL_RESET_CANCEL) || (state_d == CTL_RESET_DRAIN)
                                 || (state_d == CTL_RESET_ACK))) begin
        flr_q <= 1'b1;
      end

      // Cancel-all, once per reset and once per abrupt shutdown
      // A reset always sends its own cancel, even if a shutdown cancel is
      // taken in the same cycle, because a descriptor accepted alongside
      // that one would otherwise escape it.
      if (enter_reset) begin
        cancel_q <= 1'b1;
      end else if (all_taken) begin
        cancel_q <= 1'b0;
      end else if (!cancel_sent_q && abrupt
                   && (enter_shutdown || (state_q == CTL_SHUT_DRAIN))) begin
        cancel_q <= 1'b1;
      end

      if (state_q == CTL_CLEAR) begin
        cancel_sent_q <= 1'b0;
      end else if (enter_reset || all_taken) begin
        cancel_sent_q <= 1'b1;
      end

      // Host reads stay stopped from an abrupt shutdown until the clear
      if (state_q == CTL_CLEAR) begin
        abrupt_q <= 1'b0;
      end else if (dispatch_en_o && abrupt) begin
        abrupt_q <= 1'b1;
      end
    end
  end

  // A controller reset must stop new work in the cycle CC.EN reads 0, so the
  // enables look at CC directly instead of waiting for the state to move.
  assign fetch_en_o = (state_q == CTL_READY) && cc_i.en && (cc_i.shn == 2'b00);
  assign dispatch_en_o = ((state_q == CTL_READY) || (state_q == CTL_SHUT_DRAIN)
      || (state_q == CTL_SHUT_ACK) || (state_q == CTL_SHUT_DONE)) && cc_i.en;
  assign cpl_en_o = dispatch_en_o;
  assign hrd_en_o = dispatch_en_o && !abrupt && !abrupt_q;

  // From the first cycle of a controller reset or FLR to its clear. A reset
  // that starts while CSTS.RDY is 0 (from FAILED, or an FLR of a disabled
  // controller) counts too, which the enables alone would miss.
  assign reset_active_o =
      (state_q inside {CTL_RESET_CANCEL, CTL_RESET_DRAIN, CTL_RESET_ACK, CTL_CLEAR})
      || (!cc_i.en && (state_q inside {CTL_FAILED, CTL_READY, CTL_SHUT_DRAIN, CTL_SHUT_ACK,
                                       CTL_SHUT_DONE}));

  assign rdy_o = rdy_q;
  assign csts_o = '{pp: 1'b0, nssro: 1'b0, shst: shst_q, cfs: cfs_q, rdy: rdy_q};
  assign clr_o = clr_q;
  assign flr_clr_o = flr_clr_q;
  assign flr_done_o = flr_done_q;
  assign adm_load_o = adm_load_q;

  // Cancel port
  // A cancel-one from tn_cmd shares the port with our cancel-all. Whichever
  // the port is showing stays until taken, and otherwise cancel-all goes
  // first. A reset's cancel-all also waits for a descriptor that the port
  // was already presenting to be taken, so that it covers that one too.
  // Dispatch has stopped by then, so only a descriptor held over from the
  // cycle before can be on the port, and a flop tells us that.
  assign all_ready = cancel_q && (all_shown_q || !desc_held_q || (state_q != CTL_RESET_CANCEL));
  assign show_all = all_ready && !one_shown_q;

  // An abrupt shutdown's cancel-all that is taken beside a waiting descriptor
  // does not count for a reset, which then sends its own after that one.
  assign all_taken = show_all && be_cancel_ready_i && !((state_q == CTL_RESET_CANCEL) && desc_held_q);
  assign be_cancel_valid_o = show_all || cancel_one_valid_i;
  assign be_cancel_o = show_all ? '{all: 1'b1, tag: '0} : '{all: 1'b0, tag: cancel_one_tag_i};
  assign cancel_one_ready_o = be_cancel_ready_i && !show_all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_shown_q <= 1'b0;
      all_shown_q <= 1'b0;
      desc_held_q <= 1'b0;
    end else begin
      one_shown_q <= cancel_one_valid_i && !show_all && !be_cancel_ready_i;
      all_shown_q <= show_all && !be_cancel_ready_i;
      desc_held_q <= be_desc_valid_i && !be_desc_ready_i;
    end
  end

  assign evt_enabled_o = evt_enabled_q;
  assign evt_reset_quiet_o = evt_reset_quiet_q;
  assign evt_shutdown_quiet_o = evt_shutdown_quiet_q;

  // Abort slots
  tn_ctl_abort u_abort (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_q),
      .busy_o          (abort_busy),
      .io_fetch_i      (io_fetch_i),
      .io_fetch_seq_i  (io_fetch_seq_i),
      .cpl_note_valid_i(cpl_note_valid_i),
      .cpl_note_seq_i  (cpl_note_seq_i),
      .arm_i           (abort_arm),
      .release_i       (abort_release),
      .id_write_i      (abort_id_write),
      .id_wdata_i      (rb_req_i.wdata),
      .armed_o         (abort_armed),
      .closed_o        (abort_closed),
      .aborted_o       (abort_aborted),
      .id_o            (abort_id),
      .slots_o         (abort_slots_o),
      .hit_valid_i     (abort_hit_valid_i),
      .hit_i           (abort_hit_i),
      .done_o          (evt_abort_done_o)
  );

  // Work of our own: a state that moves without an outside event, a pulse
  // or response being presented, or an Abort slot about to close.
  assign busy_o = (state_q == CTL_LOAD) || (state_q == CTL_SHUT_DRAIN)
      || (state_q == CTL_RESET_CANCEL) || (state_q == CTL_RESET_DRAIN) || (state_q == CTL_CLEAR)
      || (state_q == CTL_OFF && (cc_i.en || flr_req_i)) || cancel_q || clr_q || adm_load_q
      || evt_enabled_q || evt_reset_quiet_q || evt_shutdown_quiet_q || rsp_valid_q || abort_busy;

  // Checks
  `TN_ASSERT_HANDSHAKE(CtlCancelStable, be_cancel_valid_o, be_cancel_ready_i, be_cancel_o, clk_i,
                       rst_ni)
  `TN_ASSERT(CtlClearOneCycle, !(clr_o && $past(clr_o)), clk_i, rst_ni)
  `TN_ASSERT(CtlClearIsPulse, !(clr_o && (state_q != CTL_CLEAR)), clk_i, rst_ni)
  `TN_ASSERT(CtlFetchNeedsReady, !fetch_en_o || rdy_q, clk_i, rst_ni)
  `TN_ASSERT(CtlCplNeedsReady, !cpl_en_o || rdy_q, clk_i, rst_ni)
  `TN_ASSERT(CtlNoWorkDuringReset,
             !(fetch_en_o || dispatch_en_o || cpl_en_o) || !cancel_q || (state_q == CTL_SHUT_DRAIN),
             clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlCancelOneHeld, one_shown_q, cancel_one_valid_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlOnlyHeldDescInReset, state_q == CTL_RESET_CANCEL,
                  be_desc_valid_i == desc_held_q, clk_i, rst_ni)
  `TN_ASSERT(
      CtlNoDescAfterCancelAll,
      !be_desc_valid_i || !((state_q == CTL_RESET_DRAIN) || (state_q == CTL_RESET_ACK) || (state_q == CTL_CLEAR)),
      clk_i, rst_ni)
  `TN_ASSERT(CtlFlrClearWithClear, !flr_clr_o || clr_o, clk_i, rst_ni)
  `TN_ASSERT(
      CtlShstCompleteOnlyDone,
      (shst_q != SHST_COMPLETE) || (state_q == CTL_SHUT_DONE) || (state_q >= CTL_RESET_CANCEL),
      clk_i, rst_ni)
  `TN_ASSERT(CtlStateKnown, state_q <= CTL_FLR_DONE, clk_i, rst_ni)

  // Stop signals to tn_sqf, tn_cmd, tn_prp, tn_dma and tn_cq
  `TN_ASSERT(CtlStoppedInReset,
             !(fetch_en_o || dispatch_en_o || cpl_en_o || hrd_en_o) || (state_q < CTL_RESET_CANCEL),
             clk_i, rst_ni)
  `TN_ASSERT(CtlStoppedWithoutEnable,
             !(fetch_en_o || dispatch_en_o || cpl_en_o || hrd_en_o) || cc_i.en, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlFetchStartsAtEnable, $rose(fetch_en_o), $past(state_q) == CTL_LOAD, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(CtlDispatchStartsAtEnable, $rose(dispatch_en_o), $past(state_q) == CTL_LOAD,
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlHostReadsStartAtEnable, $rose(hrd_en_o), $past(state_q) == CTL_LOAD, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(CtlHostReadsNeedDispatch, hrd_en_o, dispatch_en_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlLoadDoneInLoad, adm_load_done_i, state_q == CTL_LOAD, clk_i, rst_ni)

  // Quiet events only after every unit has been idle for the settle time
  `TN_ASSERT_IMPL(CtlResetQuietIdle, evt_reset_quiet_q, $past(units_idle_q, 2) && $past
                  (units_idle_q, 3), clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlShutdownQuietIdle, evt_shutdown_quiet_q, $past(units_idle_q && all_parked_q, 2)
                  && $past(units_idle_q && all_parked_q, 3), clk_i, rst_ni)

  // Clear and FLR done
  `TN_ASSERT_IMPL(CtlClearAfterAck, clr_o, $past(state_q) == CTL_RESET_ACK, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlFlrDoneAfterClear, $rose(flr_done_o), $past(flr_clr_o), clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlFlrDoneHeld, $past(flr_done_o && flr_req_i), flr_done_o, clk_i, rst_ni)

  // Cancel-one from tn_cmd and cancel-all to the back end
  `TN_ASSERT_HANDSHAKE(CtlCancelOneStable, cancel_one_valid_i, cancel_one_ready_o,
                       cancel_one_tag_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlCancelAllOwed, (state_q == CTL_RESET_CANCEL) && !desc_held_q && !one_shown_q,
                  be_cancel_valid_o && be_cancel_o.all, clk_i, rst_ni)
  `TN_ASSERT_IMPL(
      CtlCancelAllCoversDesc, (state_q == CTL_RESET_CANCEL) && (state_d == CTL_RESET_DRAIN),
      be_cancel_valid_o && be_cancel_ready_i && be_cancel_o.all && !be_desc_valid_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CtlOneCancelAllPerReset, state_q > CTL_RESET_CANCEL,
                  !(be_cancel_valid_o && be_cancel_o.all), clk_i, rst_ni)
  `TN_COVER(CtlFlr, flr_clr_o, clk_i, rst_ni)
  `TN_COVER(CtlShutdownDone, state_q == CTL_SHUT_DONE, clk_i, rst_ni)
  `TN_COVER(CtlCancelAllWaitsForDesc, (state_q == CTL_RESET_CANCEL) && desc_held_q, clk_i, rst_ni)
  `TN_COVER(CtlResetDuringShutdown, (state_q == CTL_SHUT_DRAIN) && enter_reset, clk_i, rst_ni)

endmodule
