// Host to slot mover
//
// Each piece's host segments are cut into reads of up to 512 bytes, one per
// 512-byte host block. Every returned beat is placed in its slot and passed
// to tn_dma_h2c_wr, which writes it to the buffer at once. Reads complete
// out of order, so per-read state sits in a tracker indexed by the read
// context. The pieces of a chunk share one chunk table entry, and the chunk
// is reported once its last piece is planned, its reads are back and every
// buffer write is answered.
module tn_dma_h2c
  import tn_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clr_i,
    input  logic      ret_i,
    output logic      busy_o,
    output logic      idle_o,
    input  logic      hrd_en_i,
    input  logic      move_en_i,
    input  logic      chunk_valid_i,
    output logic      chunk_ready_o,
    input  slot_t     chunk_slot_i,
    input  hseg_t     chunk_seg0_i,
    input  hseg_t     chunk_seg1_i,
    input  baddr_t    chunk_base_i,
    input  logic      chunk_more_i,
    input  status_t   chunk_status_i,
    output logic      hrd_valid_o,
    input  logic      hrd_ready_i,
    output hrd_req_t  hrd_o,
    input  logic      hrdb_valid_i,
    output logic      hrdb_ready_o,
    input  hrd_beat_t hrdb_i,

    output logic               m_buf_awvalid_o,
    input  logic               m_buf_awready_i,
    output logic [  BID_W-1:0] m_buf_awid_o,
    output logic [BADDR_W-1:0] m_buf_awaddr_o,
    output logic [        7:0] m_buf_awlen_o,
    output logic [        2:0] m_buf_awsize_o,
    output logic [        1:0] m_buf_awburst_o,
    output logic               m_buf_wvalid_o,
    input  logic               m_buf_wready_i,
    output logic [ DATA_W-1:0] m_buf_wdata_o,
    output logic [ STRB_W-1:0] m_buf_wstrb_o,
    output logic               m_buf_wlast_o,
    input  logic               m_buf_bvalid_i,
    output logic               m_buf_bready_o,
    input  logic [  BID_W-1:0] m_buf_bid_i,
    input  logic [        1:0] m_buf_bresp_i,

    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output dma_evt_t evt_o
);

  `include "tn_assert.svh"

  localparam int unsigned CHUNKS = 1 << BID_W;
  localparam int unsigned CHUNK_IDX_W = BID_W;
  localparam int unsigned TRACKS = HOST_RIDS;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACKS);
  localparam int unsigned OFF_W = PAGE_SHIFT;
  // A chunk of many pieces can have every tracker open, and up to about
  // 2,300 buffer bursts in all (one per 4-byte read, plus the beats of 4 KiB)
  localparam int unsigned READ_CNT_W = $clog2(TRACKS + 1);
  localparam int unsigned WRITE_CNT_W = 12;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned BEAT_W = 7;

  typedef logic [CHUNK_IDX_W-1:0] chunk_idx_t;
  typedef logic [TRACK_IDX_W-1:0] track_idx_t;
  typedef logic [LANE_W-1:0] lane_t;

  typedef struct packed {
    chunk_idx_t chunk;
    logic [OFF_W-1:0] slot_offset;
    lane_t first_lane;
    lane_t last_lane;
  } track_t;

  typedef enum logic [1:0] {
    ERR_NONE,
    ERR_XFER,
    ERR_INTERNAL,
    ERR_PIECE
  } err_e;

  // ------------------------------------------------------------------
  // Chunk table
  // ------------------------------------------------------------------
  logic [CHUNKS-1:0] chunk_valid_q;
  slot_t chunk_slot_q[CHUNKS];
  logic [BADDR_W-PAGE_SHIFT-1:0] chunk_base_q[CHUNKS];
  logic [CHUNKS-1:0] chunk_planned_q;
  logic [READ_CNT_W-1:0] chunk_reads_q[CHUNKS];
  logic [WRITE_CNT_W-1:0] chunk_writes_q[CHUNKS];
  err_e chunk_err_q[CHUNKS];
  status_t chunk_status_q[CHUNKS];

  logic chunk_free_any;
  chunk_idx_t chunk_free_idx;
  logic chunk_done_any;
  chunk_idx_t chunk_done_idx;

  always_comb begin
    chunk_free_any = 1'b0;
    chunk_free_idx = '0;
    chunk_done_any = 1'b0;
    chunk_done_idx = '0;
    for (int i = int'(CHUNKS) - 1; i >= 0; i--) begin
      if (!chunk_valid_q[i]) begin
        chunk_free_any = 1'b1;
        chunk_free_idx = chunk_idx_t'(i);
      end
      if (chunk_valid_q[i] && chunk_planned_q[i] && chunk_reads_q[i] == '0 && chunk_writes_q[i] == '0) begin
        chunk_done_any = 1'b1;
        chunk_done_idx = chunk_idx_t'(i);
      end
    end
  end

  // ------------------------------------------------------------------
  // Read planner
  // ------------------------------------------------------------------
  logic plan_active_q;
  chunk_idx_t plan_chunk_q;
  logic plan_seg1_q;
  logic plan_more_q;
  haddr_t plan_addr_q;
  seglen_t plan_rem_q;
  logic [OFF_W-1:0] plan_offset_q;
  hseg_t plan_next_q;

  logic [TRACKS-1:0] track_valid_q;
  logic track_free_any;
  track_idx_t track_free_idx;

  logic hrd_valid_q;
  haddr_t hrd_addr_q;
  blen_t hrd_len_q;
  rctx_t hrd_ctx_q;

  // The chunk whose pieces are coming in
  logic open_q;
  chunk_idx_t open_idx_q;
  chunk_idx_t take_idx;

  logic chunk_take;
  logic plan_step;
  logic plan_drop;
  logic plan_end;
  logic [9:0] step_room;
  seglen_t step_len;
  logic step_seg_end;
  track_t step_track;

  always_comb begin
    track_free_any = 1'b0;
    track_free_idx = '0;
    for (int i = int'(TRACKS) - 1; i >= 0; i--) begin
      if (!track_valid_q[i]) begin
        track_free_any = 1'b1;
        track_free_idx = track_idx_t'(i);
      end
    end
  end

  assign chunk_ready_o = !plan_active_q && (open_q || chunk_free_any);
  assign chunk_take = chunk_valid_i && chunk_ready_o;
  assign take_idx = open_q ? open_idx_q : chunk_free_idx;
  assign plan_step = plan_active_q && track_free_any && (!hrd_valid_q || hrd_ready_i) && hrd_en_i;

  // Once host reads stop, the rest of the chunk is given up and it ends in
  // Internal Error when the reads already issued are back
  assign plan_drop = plan_active_q && !hrd_en_i;
  assign plan_end = plan_drop || (plan_step && step_seg_end && (plan_seg1_q || plan_next_q.len == '0));

  always_comb begin
    step_room = 10'(HOST_RD_MAX_BYTES) - 10'(plan_addr_q[8:0]);
    step_len  = plan_rem_q;
    if (plan_rem_q > seglen_t'(step_room)) begin
      step_len = seglen_t'(step_room);
    end
    step_seg_end = (step_len == plan_rem_q);
    step_track.chunk = plan_chunk_q;
    step_track.slot_offset = plan_offset_q;
    step_track.first_lane = plan_addr_q[4:0];
    step_track.last_lane = lane_t'(plan_addr_q[4:0] + lane_t'(step_len) - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_active_q <= 1'b0;
      hrd_valid_q   <= 1'b0;
      open_q        <= 1'b0;
    end else if (clr_i) begin
      plan_active_q <= 1'b0;
      hrd_valid_q   <= 1'b0;
      open_q        <= 1'b0;
    end else begin
      if (chunk_take) begin
        open_q <= chunk_more_i;
      end
      if (hrd_valid_q && hrd_ready_i) begin
        hrd_valid_q <= 1'b0;
      end
      if (plan_step) begin
        hrd_valid_q <= 1'b1;
      end
      if (chunk_take) begin
        plan_active_q <= (chunk_seg0_i.len != '0) || (chunk_seg1_i.len != '0);
      end else if (plan_end) begin
        plan_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_take) begin
      open_idx_q    <= take_idx;
      plan_chunk_q  <= take_idx;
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
        // Short of its segment end a step ends on a block boundary, which may be a page end
        plan_addr_q <= {plan_addr_q[HADDR_W-1:9] + 1'b1, 9'd0};
        plan_rem_q  <= plan_rem_q - step_len;
      end
    end
    if (plan_step) begin
      hrd_addr_q <= plan_addr_q;
      hrd_ctx_q  <= rctx_t'(track_free_idx);
    end
  end

  // tn_hif takes the request length into its read credits, so it has a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hrd_len_q <= '0;
    end else if (plan_step) begin
      hrd_len_q <= blen_t'((10'(plan_addr_q[4:0]) + 10'(step_len) - 1'b1) >> 5);
    end
  end

  assign hrd_valid_o = hrd_valid_q;
  assign hrd_o = '{addr: hrd_addr_q, len: hrd_len_q, ctx: hrd_ctx_q};

  // ------------------------------------------------------------------
  // Read trackers
  // ------------------------------------------------------------------
  track_t track_rdata;
  logic [3:0] track_beat_q[TRACKS];
  track_idx_t beat_track;
  logic beat_take;

  assign beat_track = track_idx_t'(hrdb_i.ctx);

  tn_ram_1r1w #(
      .DEPTH(TRACKS),
      .WIDTH($bits(track_t))
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (plan_step && !ret_i),
      .waddr_i(track_free_idx),
      .wdata_i(step_track),
      .re_i   (beat_take && !ret_i),
      .raddr_i(beat_track),
      .rdata_o(track_rdata)
  );

  // ------------------------------------------------------------------
  // Beat pipeline
  // ------------------------------------------------------------------
  // Tracker lookup and lane placement, then the slot writer
  logic s1_valid_q;
  data_t s1_data_q;
  track_idx_t s1_track_q;
  logic s1_last_q;
  logic s1_bad_q;
  logic [3:0] s1_beat_q;

  logic s1_move;
  logic wr_ready;
  logic wr_busy;
  logic wr_idle;
  chunk_idx_t wr_chunk;
  logic wr_read_done;
  logic wr_bad;
  logic wr_write;
  chunk_idx_t wr_write_chunk;

  assign s1_move = s1_valid_q && wr_ready;
  assign hrdb_ready_o = !s1_valid_q || s1_move;
  assign beat_take = hrdb_valid_i && hrdb_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      if (beat_take) begin
        s1_valid_q <= 1'b1;
      end else if (s1_move) begin
        s1_valid_q <= 1'b0;
      end
    end
  end

  // Slot position of the beat's lane 0, modulo 4 KiB. The first beat of an
  // unaligned read starts at slot beat -1, which wraps to 127 here and is
  // never written because its lanes are all masked.
  logic [OFF_W-1:0] s1_pos;
  strb_t s1_host_mask;
  strb_t s1_rot_mask;
  strb_t s1_upper;
  strb_t s1_prev_mask;
  strb_t s1_carry_mask;
  logic [LANE_W-1:0] s1_rot;

  always_comb begin
    s1_pos = track_rdata.slot_offset - OFF_W'(track_rdata.first_lane) + OFF_W'({s1_beat_q, 5'b0});
    s1_rot = s1_pos[LANE_W-1:0];
    s1_host_mask = '1;
    if (s1_beat_q == '0) begin
      s1_host_mask = s1_host_mask << track_rdata.first_lane;
    end
    if (s1_last_q) begin
      s1_host_mask = s1_host_mask & (strb_t'('1) >> (5'd31 - track_rdata.last_lane));
    end
    s1_rot_mask = (s1_host_mask << s1_rot) | (s1_host_mask >> (6'd32 - 6'(s1_rot)));
    s1_upper = strb_t'('1) << s1_rot;

    // Lanes of the carry that the previous beat of the read left
    s1_prev_mask = (s1_beat_q == 4'd1) ? strb_t'('1) << track_rdata.first_lane : '1;
    s1_carry_mask = ((s1_prev_mask << s1_rot) | (s1_prev_mask >> (6'd32 - 6'(s1_rot)))) & ~s1_upper;
    if (s1_beat_q == '0) begin
      s1_carry_mask = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      s1_data_q  <= hrdb_i.data;
      s1_track_q <= beat_track;
      s1_last_q  <= hrdb_i.last;
      s1_bad_q   <= (hrdb_i.resp != HRESP_OK);
      s1_beat_q  <= track_beat_q[beat_track];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
      for (int i = 0; i < int'(TRACKS); i++) begin
        track_beat_q[i] <= '0;
      end
    end else if (clr_i) begin
      track_valid_q <= '0;
      for (int i = 0; i < int'(TRACKS); i++) begin
        track_beat_q[i] <= '0;
      end
    end else begin
      if (plan_step) begin
        track_valid_q[track_free_idx] <= 1'b1;
      end
      if (s1_move && s1_last_q) begin
        track_valid_q[s1_track_q] <= 1'b0;
      end
      if (beat_take) begin
        track_beat_q[beat_track] <= hrdb_i.last ? 4'd0 : track_beat_q[beat_track] + 1'b1;
      end
    end
  end

  // Slot writes
  tn_dma_h2c_wr #(
      .CHUNK_IDX_W(CHUNK_IDX_W),
      .TRACK_IDX_W(TRACK_IDX_W),
      .LANE_W     (LANE_W),
      .BEAT_W     (BEAT_W)
  ) u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .ret_i            (ret_i),
      .busy_o           (wr_busy),
      .idle_o           (wr_idle),
      .move_en_i        (move_en_i),
      .beat_valid_i     (s1_valid_q),
      .beat_ready_o     (wr_ready),
      .beat_data_i      (s1_data_q),
      .beat_track_i     (s1_track_q),
      .beat_chunk_i     (track_rdata.chunk),
      .beat_last_i      (s1_last_q),
      .beat_bad_i       (s1_bad_q),
      .beat_rot_i       (s1_rot),
      .beat_pos_i       (s1_pos[BEAT_W+4:5]),
      .beat_mask0_i     (s1_rot_mask & s1_upper),
      .beat_mask1_i     (s1_rot_mask & ~s1_upper),
      .beat_carry_mask_i(s1_carry_mask),
      .chunk_o          (wr_chunk),
      .base_i           (chunk_base_q[wr_chunk]),
      .read_done_o      (wr_read_done),
      .bad_o            (wr_bad),
      .write_o          (wr_write),
      .write_chunk_o    (wr_write_chunk),
      .m_buf_awvalid_o  (m_buf_awvalid_o),
      .m_buf_awready_i  (m_buf_awready_i),
      .m_buf_awid_o     (m_buf_awid_o),
      .m_buf_awaddr_o   (m_buf_awaddr_o),
      .m_buf_awlen_o    (m_buf_awlen_o),
      .m_buf_awsize_o   (m_buf_awsize_o),
      .m_buf_awburst_o  (m_buf_awburst_o),
      .m_buf_wvalid_o   (m_buf_wvalid_o),
      .m_buf_wready_i   (m_buf_wready_i),
      .m_buf_wdata_o    (m_buf_wdata_o),
      .m_buf_wstrb_o    (m_buf_wstrb_o),
      .m_buf_wlast_o    (m_buf_wlast_o)
  );

  assign m_buf_bready_o = 1'b1;

  // ------------------------------------------------------------------
  // Chunk accounting
  // ------------------------------------------------------------------
  logic evt_valid_q;
  dma_evt_t evt_q;
  logic evt_load;

  assign evt_load = chunk_done_any && (!evt_valid_q || evt_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= '0;
      chunk_planned_q <= '0;
      evt_valid_q <= 1'b0;
      for (int i = 0; i < int'(CHUNKS); i++) begin
        chunk_reads_q[i]  <= '0;
        chunk_writes_q[i] <= '0;
        chunk_err_q[i]    <= ERR_NONE;
      end
    end else if (clr_i) begin
      chunk_valid_q <= '0;
      chunk_planned_q <= '0;
      evt_valid_q <= 1'b0;
      for (int i = 0; i < int'(CHUNKS); i++) begin
        chunk_reads_q[i]  <= '0;
        chunk_writes_q[i] <= '0;
        chunk_err_q[i]    <= ERR_NONE;
      end
    end else begin
      if (evt_valid_q && evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
      if (evt_load) begin
        evt_valid_q <= 1'b1;
      end

      for (int i = 0; i < int'(CHUNKS); i++) begin
        logic read_up, read_down, write_up, write_down;
        read_up = plan_step && plan_chunk_q == chunk_idx_t'(i);
        read_down = wr_read_done && wr_chunk == chunk_idx_t'(i);
        write_up = wr_write && wr_write_chunk == chunk_idx_t'(i);
        write_down = m_buf_bvalid_i && m_buf_bid_i == chunk_idx_t'(i);
        if (read_up && !read_down) begin
          chunk_reads_q[i] <= chunk_reads_q[i] + 1'b1;
        end else if (!read_up && read_down) begin
          chunk_reads_q[i] <= chunk_reads_q[i] - 1'b1;
        end
        if (write_up && !write_down) begin
          chunk_writes_q[i] <= chunk_writes_q[i] + 1'b1;
        end else if (!write_up && write_down) begin
          chunk_writes_q[i] <= chunk_writes_q[i] - 1'b1;
        end
        if (chunk_err_q[i] == ERR_NONE) begin
          if (chunk_take && take_idx == chunk_idx_t'(i) && chunk_status_i != STATUS_OK) begin
            chunk_err_q[i] <= ERR_PIECE;
          end else if (wr_bad && wr_chunk == chunk_idx_t'(i)) begin
            chunk_err_q[i] <= ERR_XFER;
          end else if ((write_down && m_buf_bresp_i != 2'b00)
                       || (plan_drop && plan_chunk_q == chunk_idx_t'(i))) begin
            chunk_err_q[i] <= ERR_INTERNAL;
          end
        end
      end

      if (plan_end && !plan_more_q) begin
        chunk_planned_q[plan_chunk_q] <= 1'b1;
      end
      if (evt_load) begin
        chunk_valid_q[chunk_done_idx]   <= 1'b0;
        chunk_planned_q[chunk_done_idx] <= 1'b0;
        chunk_err_q[chunk_done_idx]     <= ERR_NONE;
      end
      if (chunk_take) begin
        chunk_valid_q[take_idx] <= 1'b1;
        chunk_planned_q[take_idx] <= !chunk_more_i && (chunk_seg0_i.len == '0)
            && (chunk_seg1_i.len == '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_take) begin
      chunk_slot_q[take_idx] <= chunk_slot_i;
      chunk_base_q[take_idx] <= chunk_base_i[BADDR_W-1:PAGE_SHIFT];
    end
    if (chunk_take && chunk_status_i != STATUS_OK) begin
      chunk_status_q[take_idx] <= chunk_status_i;
    end
    if (evt_load) begin
      evt_q.slot <= chunk_slot_q[chunk_done_idx];
      evt_q.h2c  <= 1'b1;
      evt_q.drop <= 1'b0;
      case (chunk_err_q[chunk_done_idx])
        ERR_XFER: evt_q.status <= mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
        ERR_INTERNAL: evt_q.status <= mk_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);
        ERR_PIECE: evt_q.status <= chunk_status_q[chunk_done_idx];
        ERR_NONE: evt_q.status <= STATUS_OK;
        default: evt_q.status <= STATUS_OK;
      endcase
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = (plan_active_q && (track_free_any || !hrd_en_i)) || hrd_valid_q || s1_valid_q || wr_busy
      || evt_valid_q || chunk_done_any;
  assign idle_o = !plan_active_q && !hrd_valid_q && !s1_valid_q && wr_idle && !evt_valid_q
      && (chunk_valid_q == '0);

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(HrdStable, hrd_valid_o, hrd_ready_i, hrd_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(EvtStable, evt_valid_o, evt_ready_i, evt_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(ReadIn512, hrd_valid_o, (5'(hrd_o.addr[8:5]) + 5'(hrd_o.len)) < 5'd16, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(BeatHasTracker, hrdb_valid_i, track_valid_q[beat_track], clk_i, rst_ni)
  `TN_ASSERT_IMPL(BResponseHasChunk, m_buf_bvalid_i,
                  chunk_valid_q[m_buf_bid_i] && chunk_writes_q[m_buf_bid_i] != '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(
      BufferInPage, chunk_valid_i,
      14'(chunk_base_i[PAGE_SHIFT-1:0]) + 14'(chunk_seg0_i.len) + 14'(chunk_seg1_i.len) <= 14'(PAGE_BYTES),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(PlanHasChunk, plan_active_q, chunk_valid_q[plan_chunk_q], clk_i, rst_ni)
  `TN_ASSERT_IMPL(OpenChunkWaits, open_q,
                  chunk_valid_q[open_idx_q] && !chunk_planned_q[open_idx_q], clk_i, rst_ni)
  `TN_ASSERT_IMPL(OpenSameSlot, chunk_valid_i && open_q, chunk_slot_i == chunk_slot_q[open_idx_q],
                  clk_i, rst_ni)

endmodule
