// Slot to host mover
//
// Pieces are cut into host bursts, one per 256-byte host block. Slot beats are read and rotated
// into a beat FIFO, and a burst's write goes up once its beats are in and its chunk may finish.
module tn_dma_c2h
  import tn_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clr_i,
    input  logic      ret_i,
    output logic      busy_o,
    output logic      idle_o,
    input  logic      move_en_i,
    input  logic      chunk_valid_i,
    output logic      chunk_ready_o,
    input  slot_t     chunk_slot_i,
    input  hseg_t     chunk_seg0_i,
    input  hseg_t     chunk_seg1_i,
    input  baddr_t    chunk_base_i,
    input  logic      chunk_more_i,
    output logic      hwr_valid_o,
    input  logic      hwr_ready_i,
    output hwr_req_t  hwr_o,
    output logic      hwrb_valid_o,
    input  logic      hwrb_ready_i,
    output hwr_beat_t hwrb_o,

    output logic               m_buf_arvalid_o,
    input  logic               m_buf_arready_i,
    output logic [  BID_W-1:0] m_buf_arid_o,
    output logic [BADDR_W-1:0] m_buf_araddr_o,
    output logic [        7:0] m_buf_arlen_o,
    output logic [        2:0] m_buf_arsize_o,
    output logic [        1:0] m_buf_arburst_o,
    input  logic               m_buf_rvalid_i,
    output logic               m_buf_rready_o,
    input  logic [  BID_W-1:0] m_buf_rid_i,
    input  logic [ DATA_W-1:0] m_buf_rdata_i,
    input  logic [        1:0] m_buf_rresp_i,
    input  logic               m_buf_rlast_i,

    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output dma_evt_t evt_o
);

  `include "tn_assert.svh"

  localparam int unsigned OFF_W = PAGE_SHIFT;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned BEATS = 64;
  localparam int unsigned RESERVED_W = $clog2(BEATS + 1);
  localparam int unsigned BURSTS = 8;
  localparam int unsigned SBEAT_W = 4;

  typedef logic [LANE_W-1:0] lane_t;

  typedef struct packed {
    haddr_t addr;
    logic [SBEAT_W-1:0] slot_beats;
    blen_t host_len;
    lane_t rot;
    logic delta;
    lane_t first_lane;
    lane_t last_lane;
    logic chunk_last;
    slot_t slot;
  } burst_t;

  typedef struct packed {
    haddr_t addr;
    blen_t  len;
    logic   chunk_last;
    slot_t  slot;
    logic   err;
  } ready_t;

  // FIFO fields read into control state, whose storage has a reset
  localparam burst_t BURST_CONTROL = '{
      slot_beats: '1,
      host_len: '1,
      rot: '1,
      delta: 1'b1,
      chunk_last: 1'b1,
      default: '0
  };
  localparam ready_t READY_CONTROL = '{len: '1, chunk_last: 1'b1, default: '0};

  // ------------------------------------------------------------------
  // Burst planner
  // ------------------------------------------------------------------
  logic plan_active_q;
  slot_t plan_slot_q;
  logic [BADDR_W-PAGE_SHIFT-1:0] plan_base_q;
  logic plan_seg1_q;
  logic plan_more_q;
  haddr_t plan_addr_q;
  seglen_t plan_rem_q;
  logic [OFF_W-1:0] plan_offset_q;
  hseg_t plan_next_q;

  logic chunk_take;
  logic plan_step;
  logic [8:0] step_room;
  seglen_t step_len;
  logic step_seg_end;
  logic step_chunk_end;

  // Planned burst waiting for FIFO room and AR
  logic burst_valid_q;
  burst_t burst_q;
  blen_t burst_len_q;
  logic burst_last_q;
  logic [OFF_W-6:0] burst_first_q;
  logic [OFF_W-6:0] burst_end_q;
  logic [BADDR_W-PAGE_SHIFT-1:0] burst_base_q;
  logic burst_issue;
  logic burst_skip;
  logic skip_last;

  logic ar_valid_q;
  logic [BADDR_W-1:0] ar_addr_q;
  logic [7:0] ar_len_q;

  logic [RESERVED_W-1:0] reserved_q;
  logic burst_fifo_ready;
  logic hwrb_pop;
  logic beat_pop;

  assign chunk_ready_o = !plan_active_q;
  assign chunk_take = chunk_valid_i && chunk_ready_o;
  assign plan_step = plan_active_q && (!burst_valid_q || burst_issue || burst_skip);

  always_comb begin
    step_room = 9'(HOST_WR_MAX_BYTES) - 9'(plan_addr_q[7:0]);
    step_len  = plan_rem_q;
    if (plan_rem_q > seglen_t'(step_room)) begin
      step_len = seglen_t'(step_room);
    end
    step_seg_end   = (step_len == plan_rem_q);
    step_chunk_end = step_seg_end && (plan_seg1_q || plan_next_q.len == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_active_q <= 1'b0;
      burst_valid_q <= 1'b0;
    end else if (clr_i) begin
      plan_active_q <= 1'b0;
      burst_valid_q <= 1'b0;
    end else begin
      if (chunk_take) begin
        plan_active_q <= (chunk_seg0_i.len != '0) || (chunk_seg1_i.len != '0);
      end else if (plan_step && step_chunk_end) begin
        plan_active_q <= 1'b0;
      end
      if (plan_step) begin
        burst_valid_q <= 1'b1;
      end else if (burst_issue || burst_skip) begin
        burst_valid_q <= 1'b0;
      end
    end
  end

  // The burst length and last flag feed reserved_q and the skip, so they are
  // kept apart from burst_q with a reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_len_q  <= '0;
      burst_last_q <= 1'b0;
    end else if (plan_step) begin
      burst_len_q  <= blen_t'((9'(plan_addr_q[4:0]) + 9'(step_len) - 1'b1) >> 5);
      burst_last_q <= step_chunk_end && !plan_more_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_take) begin
      plan_slot_q   <= chunk_slot_i;
      plan_base_q   <= chunk_base_i[BADDR_W-1:PAGE_SHIFT];
      plan_offset_q <= chunk_base_i[PAGE_SHIFT-1:0];
      plan_more_q   <= chunk_more_i;
      if (chunk_seg0_i.len != '0) begin
        plan_seg1_q <= 1'b0;
        plan_addr_q <= chunk_seg0_i.addr;
        plan_rem_q  <= chunk_seg0_i.len;
        plan_next_q <= chunk_seg1_i;
      end else begin
        plan_seg1_q <= 1'b1;
        plan_addr_q <= chunk_seg1_i.addr;
        plan_rem_q  <= chunk_seg1_i.len;
        plan_next_q <= '0;
      end
    end else if (plan_step) begin
      plan_offset_q <= plan_offset_q + OFF_W'(step_len);
      if (step_seg_end) begin
        plan_seg1_q <= 1'b1;
        plan_addr_q <= plan_next_q.addr;
        plan_rem_q  <= plan_next_q.len;
      end else begin
        plan_addr_q <= {plan_addr_q[HADDR_W-1:8] + 1'b1, 8'd0};
        plan_rem_q  <= plan_rem_q - step_len;
      end
    end

    if (plan_step) begin
      burst_q.addr <= plan_addr_q;
      burst_q.host_len <= '0;
      burst_q.rot <= plan_offset_q[4:0] - plan_addr_q[4:0];
      burst_q.delta <= plan_offset_q[4:0] < plan_addr_q[4:0];
      burst_q.first_lane <= plan_addr_q[4:0];
      burst_q.last_lane <= lane_t'(plan_addr_q[4:0] + lane_t'(step_len) - 1'b1);
      burst_q.chunk_last <= 1'b0;
      burst_q.slot <= plan_slot_q;
      burst_q.slot_beats <= '0;
      burst_first_q <= plan_offset_q[OFF_W-1:5];
      burst_end_q <= (OFF_W - 5)'((plan_offset_q + OFF_W'(step_len) - 1'b1) >> 5);
      burst_base_q <= plan_base_q;
    end
  end

  // Slot beats covering the burst, and the buffer read for them
  logic [OFF_W-6:0] burst_first_beat;
  logic [OFF_W-6:0] burst_last_beat;
  logic [SBEAT_W-1:0] burst_slot_beats;
  burst_t burst_entry;
  logic [RESERVED_W-1:0] burst_host_beats;

  always_comb begin
    burst_first_beat = burst_first_q;
    burst_last_beat = burst_end_q;
    burst_slot_beats = SBEAT_W'(burst_last_beat - burst_first_beat);
    burst_entry = burst_q;
    burst_entry.slot_beats = burst_slot_beats;
    burst_entry.host_len = burst_len_q;
    burst_entry.chunk_last = burst_last_q;
    burst_host_beats = RESERVED_W'(burst_len_q) + 1'b1;
  end

  assign burst_issue = burst_valid_q && (!ar_valid_q || m_buf_arready_i) && burst_fifo_ready
      && (reserved_q <= RESERVED_W'(BEATS) - burst_host_beats) && move_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      reserved_q <= '0;
    end else if (clr_i) begin
      ar_valid_q <= 1'b0;
      reserved_q <= '0;
    end else begin
      if (burst_issue) begin
        ar_valid_q <= 1'b1;
      end else if (m_buf_arready_i) begin
        ar_valid_q <= 1'b0;
      end
      reserved_q <= reserved_q + (burst_issue ? burst_host_beats : '0) - RESERVED_W'(beat_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_issue) begin
      ar_addr_q <= {burst_base_q, burst_first_beat, 5'b0};
      ar_len_q  <= 8'(burst_slot_beats);
    end
  end

  assign m_buf_arvalid_o = ar_valid_q;
  assign m_buf_arid_o = '0;
  assign m_buf_araddr_o = ar_addr_q;
  assign m_buf_arlen_o = ar_len_q;
  assign m_buf_arsize_o = 3'd5;
  assign m_buf_arburst_o = 2'b01;

  // ------------------------------------------------------------------
  // Realigner
  // ------------------------------------------------------------------
  logic active_valid;
  burst_t active;
  logic active_pop;
  logic [3:0] active_count;

  tn_fifo #(
      .WIDTH     ($bits(burst_t)),
      .DEPTH     (BURSTS),
      .RESET_MASK(BURST_CONTROL)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (burst_issue),
      .in_ready_o (burst_fifo_ready),
      .in_data_i  (burst_entry),
      .out_valid_o(active_valid),
      .out_ready_i(active_pop),
      .out_data_o (active),
      .count_o    (active_count)
  );

  // Buffer data is registered before the lane rotation
  logic r1_valid_q;
  data_t r1_data_q;
  logic r1_bad_q;
  data_t prev_q;
  logic [SBEAT_W:0] slot_count_q;
  logic [3:0] host_count_q;
  logic err_q;
  logic r1_take;
  logic flush;
  logic aligned;
  logic emit;
  logic burst_done;
  data_t emit_hi;
  hwr_beat_t beat_in;
  logic beat_in_ready;
  logic ready_in_ready;
  ready_t ready_in;

  assign flush = active_valid && (slot_count_q == {1'b0, active.slot_beats} + 1'b1)
      && (host_count_q != 4'(active.host_len) + 1'b1);
  assign r1_take = r1_valid_q && active_valid && !flush && beat_in_ready && ready_in_ready;
  // With no rotation every host beat is one slot beat, so it goes out as it
  // arrives and the burst needs no flush cycle.
  assign aligned = (active.rot == '0);
  assign emit = (flush && beat_in_ready && ready_in_ready) || (r1_take
      && (slot_count_q != '0 || active.delta || aligned) && (host_count_q != 4'(active.host_len) + 1'b1));
  assign burst_done = emit && (host_count_q == 4'(active.host_len));
  assign active_pop = burst_done;
  assign m_buf_rready_o = !r1_valid_q || r1_take;

  always_comb begin
    emit_hi = flush ? prev_q : r1_data_q;
    beat_in.data = aligned ? r1_data_q : DATA_W'({emit_hi, prev_q} >> {active.rot, 3'b000});
    beat_in.strb = '1;
    if (host_count_q == '0) begin
      beat_in.strb = beat_in.strb << active.first_lane;
    end
    if (host_count_q == 4'(active.host_len)) begin
      beat_in.strb = beat_in.strb & (strb_t'('1) >> (5'd31 - active.last_lane));
    end
    beat_in.last = (host_count_q == 4'(active.host_len));
    ready_in.addr = active.addr;
    ready_in.len = active.host_len;
    ready_in.chunk_last = active.chunk_last;
    ready_in.slot = active.slot;
    ready_in.err = err_q || (r1_take && r1_bad_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      slot_count_q <= '0;
      host_count_q <= '0;
      err_q <= 1'b0;
    end else if (clr_i) begin
      r1_valid_q <= 1'b0;
      slot_count_q <= '0;
      host_count_q <= '0;
      err_q <= 1'b0;
    end else begin
      if (m_buf_rvalid_i && m_buf_rready_o) begin
        r1_valid_q <= 1'b1;
      end else if (r1_take) begin
        r1_valid_q <= 1'b0;
      end
      if (burst_done) begin
        slot_count_q <= '0;
        host_count_q <= '0;
      end else begin
        if (r1_take) begin
          slot_count_q <= slot_count_q + 1'b1;
        end
        if (emit) begin
          host_count_q <= host_count_q + 1'b1;
        end
      end
      if (burst_done && active.chunk_last) begin
        err_q <= 1'b0;
      end else if (r1_take && r1_bad_q) begin
        err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_buf_rvalid_i && m_buf_rready_o) begin
      r1_data_q <= m_buf_rdata_i;
      r1_bad_q  <= (m_buf_rresp_i != 2'b00);
    end
    if (r1_take) begin
      prev_q <= r1_data_q;
    end
  end

  // ------------------------------------------------------------------
  // Beat FIFO and host write requests
  // ------------------------------------------------------------------
  logic beat_out_valid;
  hwr_beat_t beat_out;
  logic beat_fifo_busy;
  logic beat_fifo_empty;
  logic [RESERVED_W-1:0] beat_fifo_count;
  logic ready_valid;
  ready_t ready_burst;
  logic [3:0] ready_count;
  logic hwr_take;
  logic hwr_shown_q;
  logic ready_drop;
  logic beat_drop;
  logic [6:0] owed_q;
  logic [6:0] dropped_q;
  logic evt_valid_q;
  dma_evt_t evt_q;

  tn_ram_fifo #(
      .WIDTH($bits(hwr_beat_t)),
      .DEPTH(BEATS)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .ret_i      (ret_i),
      .in_valid_i (emit),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_out_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_fifo_count),
      .empty_o    (beat_fifo_empty),
      .busy_o     (beat_fifo_busy)
  );

  tn_fifo #(
      .WIDTH     ($bits(ready_t)),
      .DEPTH     (BURSTS),
      .RESET_MASK(READY_CONTROL)
  ) u_ready_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (burst_done),
      .in_ready_o (ready_in_ready),
      .in_data_i  (ready_in),
      .out_valid_o(ready_valid),
      .out_ready_i(hwr_take || ready_drop),
      .out_data_o (ready_burst),
      .count_o    (ready_count)
  );

  // Once moves stop, planned bursts are dropped without a buffer read. The
  // chunk's last one still ends it with an Internal Error event, but only
  // after every burst ahead of it has left, so events keep chunk order.
  assign burst_skip = burst_valid_q && !move_en_i
      && (!burst_last_q || (!evt_valid_q && !ready_valid && (active_count == '0)));
  assign skip_last = burst_skip && burst_last_q;

  // The chunk's event register must be free before its last burst goes.
  // Once moves stop, a request not yet shown to the host interface is
  // dropped with its beats, which sit behind those of every request taken.
  assign hwr_valid_o = ready_valid && (!ready_burst.chunk_last || !evt_valid_q)
      && (move_en_i || hwr_shown_q);
  assign hwr_o.addr = ready_burst.addr;
  assign hwr_o.len = ready_burst.len;
  assign hwr_take = hwr_valid_o && hwr_ready_i;
  assign ready_drop = ready_valid && (!ready_burst.chunk_last || !evt_valid_q) && !move_en_i
      && !hwr_shown_q;

  assign hwrb_valid_o = beat_out_valid && (owed_q != '0);
  assign hwrb_o = beat_out;
  assign hwrb_pop = hwrb_valid_o && hwrb_ready_i;
  assign beat_drop = beat_out_valid && (owed_q == '0) && (dropped_q != '0);
  assign beat_pop = hwrb_pop || beat_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      dropped_q <= '0;
      hwr_shown_q <= 1'b0;
      evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      owed_q <= '0;
      dropped_q <= '0;
      hwr_shown_q <= 1'b0;
      evt_valid_q <= 1'b0;
    end else begin
      owed_q <= owed_q + (hwr_take ? 7'(ready_burst.len) + 7'd1 : 7'd0) - 7'(hwrb_pop);
      dropped_q <= dropped_q + (ready_drop ? 7'(ready_burst.len) + 7'd1 : 7'd0) - 7'(beat_drop);
      hwr_shown_q <= hwr_valid_o && !hwr_ready_i;
      if (((hwr_take || ready_drop) && ready_burst.chunk_last) || skip_last) begin
        evt_valid_q <= 1'b1;
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((hwr_take || ready_drop) && ready_burst.chunk_last) begin
      evt_q.slot <= ready_burst.slot;
      evt_q.h2c <= 1'b0;
      evt_q.drop <= 1'b0;
      evt_q.status <= (ready_burst.err || ready_drop) ? mk_status(
          SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0
      ) : STATUS_OK;
    end else if (skip_last) begin
      evt_q.slot <= burst_q.slot;
      evt_q.h2c <= 1'b0;
      evt_q.drop <= 1'b0;
      evt_q.status <= mk_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = plan_active_q || burst_valid_q || ar_valid_q || r1_valid_q || flush
      || beat_fifo_busy || ready_valid || hwrb_valid_o || beat_drop || evt_valid_q;
  assign idle_o = !plan_active_q && !burst_valid_q && !ar_valid_q && (active_count == '0) && !r1_valid_q
      && beat_fifo_empty && (ready_count == '0) && (owed_q == '0) && (dropped_q == '0) && !evt_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(HwrStable, hwr_valid_o, hwr_ready_i, hwr_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(HwrbStable, hwrb_valid_o, hwrb_ready_i, hwrb_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(ArStable, m_buf_arvalid_o, m_buf_arready_i, {m_buf_araddr_o, m_buf_arlen_o},
                       clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(EvtStable, evt_valid_o, evt_ready_i, evt_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(NewReadNeedsMove, m_buf_arvalid_o && !$past(m_buf_arvalid_o && !m_buf_arready_i),
                  $past(move_en_i), clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(DropOnlyStopped, (dropped_q != '0) || ready_drop || burst_skip, !move_en_i,
                  clk_i, rst_ni)
  `TN_ASSERT(ReserveInRange, reserved_q <= RESERVED_W'(BEATS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(WriteIn256, hwr_valid_o, (4'(hwr_o.addr[7:5]) + 4'(hwr_o.len)) < 4'd8, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(ReadInSlot, m_buf_arvalid_o,
                  8'(m_buf_araddr_o[PAGE_SHIFT-1:5]) + m_buf_arlen_o < 8'd128, clk_i, rst_ni)
  `TN_ASSERT_IMPL(BeatFifoHasRoom, emit, beat_in_ready, clk_i, rst_ni)
  `TN_ASSERT(BeatsReserved, beat_fifo_count <= reserved_q, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DataHasBurst, r1_valid_q, active_valid, clk_i, rst_ni)
  `TN_ASSERT_IMPL(LastBeatEndsBurst, m_buf_rvalid_i && m_buf_rready_o && m_buf_rlast_i,
                  !r1_valid_q || r1_take, clk_i, rst_ni)
  `TN_ASSERT_IMPL(BurstCountsMatch, burst_done,
                  slot_count_q + 5'(r1_take) == {1'b0, active.slot_beats} + 1'b1, clk_i, rst_ni)
  `TN_ASSERT_IMPL(
      BufferInPage, chunk_valid_i,
      14'(chunk_base_i[PAGE_SHIFT-1:0]) + 14'(chunk_seg0_i.len) + 14'(chunk_seg1_i.len) <= 14'(PAGE_BYTES),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReadIdZero, m_buf_rvalid_i, m_buf_rid_i == '0, clk_i, rst_ni)

endmodule
