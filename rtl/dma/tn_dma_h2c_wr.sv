// Slot writer of the host to slot mover
//
// Takes one host beat a cycle, already placed by tn_dma_h2c (lane rotation,
// slot beat and masks), and turns it into buffer write bursts of one or two
// beats. A beat that straddles two slot beats leaves its upper part as a
// carry of its read tracker, kept in a RAM, and the next beat of that read
// merges it, however many beats of other reads come in between.
module tn_dma_h2c_wr
  import tn_pkg::*;
#(
    parameter int unsigned CHUNK_IDX_W = BID_W,
    parameter int unsigned TRACK_IDX_W = $clog2(HOST_RIDS),
    parameter int unsigned LANE_W = 5,
    parameter int unsigned BEAT_W = 7
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic ret_i,
    output logic busy_o,
    output logic idle_o,
    input  logic move_en_i,

    // Placed beats
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    input  data_t                          beat_data_i,
    input  logic  [       TRACK_IDX_W-1:0] beat_track_i,
    input  logic  [       CHUNK_IDX_W-1:0] beat_chunk_i,
    input  logic                           beat_last_i,
    input  logic                           beat_bad_i,
    input  logic  [            LANE_W-1:0] beat_rot_i,
    input  logic  [            BEAT_W-1:0] beat_pos_i,
    input  strb_t                          beat_mask0_i,
    input  strb_t                          beat_mask1_i,
    input  strb_t                          beat_carry_mask_i,
    // Chunk lookups and accounting
    output logic  [       CHUNK_IDX_W-1:0] chunk_o,
    input  logic  [BADDR_W-PAGE_SHIFT-1:0] base_i,
    output logic                           read_done_o,
    output logic                           bad_o,
    output logic                           write_o,
    output logic  [       CHUNK_IDX_W-1:0] write_chunk_o,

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
    output logic               m_buf_wlast_o
);

  `include "tn_assert.svh"

  localparam int unsigned TRACKS = 1 << TRACK_IDX_W;

  typedef logic [CHUNK_IDX_W-1:0] chunk_idx_t;
  typedef logic [TRACK_IDX_W-1:0] track_idx_t;

  logic s2_valid_q;
  data_t s2_data_q;
  track_idx_t s2_track_q;
  chunk_idx_t s2_chunk_q;
  logic s2_last_q;
  logic s2_bad_q;
  logic [LANE_W-1:0] s2_rot_q;
  logic [BEAT_W-1:0] s2_beat_q;
  strb_t s2_mask0_q;
  strb_t s2_mask1_q;
  strb_t s2_carry_mask_q;
  logic s2_carry_fwd_q;
  logic s2_second_q;

  typedef struct packed {
    chunk_idx_t id;
    baddr_t addr;
    logic two;
  } aw_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_t;

  aw_t aw_in, aw_out;
  w_t w_in, w_out;
  logic aw_out_valid;
  logic w_out_valid;
  logic [1:0] aw_count;
  logic [1:0] w_count;

  logic s2_load;
  logic s2_drop;
  logic s2_done;
  logic s2_push_aw;
  logic s2_push_w;
  logic aw_in_ready;
  logic w_in_ready;

  assign beat_ready_o = !s2_valid_q || s2_done;
  assign s2_load = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_second_q <= 1'b0;
    end else if (clr_i) begin
      s2_valid_q  <= 1'b0;
      s2_second_q <= 1'b0;
    end else begin
      if (s2_load) begin
        s2_valid_q  <= 1'b1;
        s2_second_q <= 1'b0;
      end else if (s2_done) begin
        s2_valid_q  <= 1'b0;
        s2_second_q <= 1'b0;
      end else if (s2_push_aw && aw_in.two) begin
        s2_second_q <= 1'b1;
      end
    end
  end

  // Carry lookup
  // The carry RAM is read as the beat enters this stage. When the beat ahead
  // writes the same tracker's carry in that cycle, the RAM still returns the
  // old word, so we take the new carry from carry_last_q instead.
  logic [TRACKS-1:0] carry_valid_q;
  data_t carry_last_q;
  data_t carry_rdata;
  logic carry_load;
  logic carry_clear;
  logic same_track_done;
  logic carry_on;

  assign same_track_done = s2_valid_q && s2_done && (s2_track_q == beat_track_i);
  assign carry_on = same_track_done ? carry_load : carry_valid_q[beat_track_i];

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_data_q       <= beat_data_i;
      s2_track_q      <= beat_track_i;
      s2_chunk_q      <= beat_chunk_i;
      s2_last_q       <= beat_last_i;
      s2_bad_q        <= beat_bad_i;
      s2_rot_q        <= beat_rot_i;
      s2_beat_q       <= beat_pos_i;
      s2_mask0_q      <= beat_mask0_i;
      s2_mask1_q      <= beat_mask1_i;
      s2_carry_mask_q <= carry_on ? beat_carry_mask_i : '0;
      s2_carry_fwd_q  <= same_track_done && carry_load;
    end
  end

  // Rotation into slot lanes
  data_t s2_rotated;

  always_comb begin
    s2_rotated = (s2_data_q << {s2_rot_q, 3'b000})
        | (s2_data_q >> ({1'b0, ~s2_rot_q, 3'b000} + 9'd8));
  end

  // Merge with the carry
  data_t carry_data;
  data_t low_data;
  strb_t low_mask;
  logic  low_has;
  logic  high_has;
  logic  s2_two;

  assign carry_data = s2_carry_fwd_q ? carry_last_q : carry_rdata;

  always_comb begin
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      low_data[8*lane+:8] = s2_carry_mask_q[lane] ? carry_data[8*lane+:8] : s2_rotated[8*lane+:8];
    end
    low_mask = s2_mask0_q | s2_carry_mask_q;
    low_has  = (low_mask != '0);
    high_has = (s2_mask1_q != '0);
    s2_two   = s2_last_q && low_has && high_has;
  end

  // An errored beat writes nothing and drops its read's carry. Once moves
  // stop, every beat is dropped in the same way, apart from the second beat
  // of a burst whose AW has gone.
  assign s2_drop = s2_bad_q || (!move_en_i && !s2_second_q);

  always_comb begin
    s2_push_aw = 1'b0;
    s2_push_w = 1'b0;
    s2_done = 1'b0;
    carry_load = 1'b0;
    carry_clear = 1'b0;
    aw_in = '0;
    w_in = '0;
    if (s2_valid_q) begin
      if (s2_drop) begin
        s2_done = 1'b1;
        carry_clear = 1'b1;
      end else if (s2_second_q) begin
        w_in = '{data: s2_rotated, strb: s2_mask1_q, last: 1'b1};
        if (w_in_ready) begin
          s2_push_w = 1'b1;
          s2_done   = 1'b1;
        end
      end else if (low_has || (s2_last_q && high_has)) begin
        aw_in.id   = s2_chunk_q;
        aw_in.addr = {base_i, low_has ? s2_beat_q : s2_beat_q + 1'b1, 5'b0};
        aw_in.two  = s2_two;
        w_in.data  = low_has ? low_data : s2_rotated;
        w_in.strb  = low_has ? low_mask : s2_mask1_q;
        w_in.last  = !s2_two;
        if (aw_in_ready && w_in_ready) begin
          s2_push_aw  = 1'b1;
          s2_push_w   = 1'b1;
          s2_done     = !s2_two;
          carry_load  = !s2_last_q && high_has;
          carry_clear = !carry_load;
        end
      end else begin
        // Nothing for this slot beat yet, only a carry for the next one
        s2_done = 1'b1;
        carry_load = !s2_last_q && high_has;
        carry_clear = !carry_load;
      end
    end
  end

  // Carry store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= '0;
    end else if (clr_i || !move_en_i) begin
      carry_valid_q <= '0;
    end else if (carry_load) begin
      carry_valid_q[s2_track_q] <= 1'b1;
    end else if (carry_clear) begin
      carry_valid_q[s2_track_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (carry_load) begin
      carry_last_q <= s2_rotated;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(TRACKS),
      .WIDTH(DATA_W)
  ) u_carry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (carry_load && !ret_i),
      .waddr_i(s2_track_q),
      .wdata_i(s2_rotated),
      .re_i   (s2_load && !ret_i),
      .raddr_i(beat_track_i),
      .rdata_o(carry_rdata)
  );

  // Chunk lookups and accounting
  assign chunk_o = s2_chunk_q;
  assign read_done_o = s2_done && s2_last_q;
  assign bad_o = s2_valid_q && s2_bad_q;
  assign write_o = s2_push_aw;
  assign write_chunk_o = aw_in.id;

  // Buffer write channels
  tn_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (s2_push_aw),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_out_valid),
      .out_ready_i(m_buf_awready_i),
      .out_data_o (aw_out),
      .count_o    (aw_count)
  );

  tn_fifo #(
      .WIDTH($bits(w_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (s2_push_w),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_out_valid),
      .out_ready_i(m_buf_wready_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign m_buf_awvalid_o = aw_out_valid;
  assign m_buf_awid_o = aw_out.id;
  assign m_buf_awaddr_o = aw_out.addr;
  assign m_buf_awlen_o = {7'b0, aw_out.two};
  assign m_buf_awsize_o = 3'd5;
  assign m_buf_awburst_o = 2'b01;
  assign m_buf_wvalid_o = w_out_valid;
  assign m_buf_wdata_o = w_out.data;
  assign m_buf_wstrb_o = w_out.strb;
  assign m_buf_wlast_o = w_out.last;

  assign busy_o = s2_valid_q || aw_out_valid || w_out_valid;
  assign idle_o = !s2_valid_q && (carry_valid_q == '0) && (aw_count == '0) && (w_count == '0);

  // Checks
  `TN_ASSERT_IMPL(NoAwQueuedWhenStopped, !$past(move_en_i) && !move_en_i, aw_count <= $past
                  (aw_count), clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(WriteInPage, s2_push_aw, 8'(aw_in.addr[PAGE_SHIFT-1:5]) + 8'(aw_in.two) < 8'd128,
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(CarryBelowRotation, s2_valid_q,
                  (s2_carry_mask_q & (strb_t'('1) << s2_rot_q)) == '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(CarryGoneAtReadEnd, $past(read_done_o), !carry_valid_q[$past(s2_track_q)], clk_i,
                  rst_ni && !clr_i)

endmodule
