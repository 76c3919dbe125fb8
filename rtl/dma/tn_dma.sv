// Host data mover
//
// A chunk arrives as one or more pieces. Host-to-slot pieces start as soon
// as they arrive. Slot-to-host pieces are parked in the descriptor RAM and
// piece pool until the back end has filled the slot and tn_cmd sends dgo,
// which moves or drops them. Both directions report one event per chunk,
// merged here with the drop events into the devt channel.
module tn_dma
  import tn_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    input  logic       ret_i,
    output logic       busy_o,
    output logic       idle_o,
    input  logic       hrd_en_i,
    input  logic       move_en_i,
    input  logic       dmac_valid_i,
    output logic       dmac_ready_o,
    input  dma_chunk_t dmac_i,
    input  logic       dgo_valid_i,
    output logic       dgo_ready_o,
    input  dma_go_t    dgo_i,
    output logic       devt_valid_o,
    input  logic       devt_ready_i,
    output dma_evt_t   devt_o,
    output logic       hrd_valid_o,
    input  logic       hrd_ready_i,
    output hrd_req_t   hrd_o,
    input  logic       hrdb_valid_i,
    output logic       hrdb_ready_o,
    input  hrd_beat_t  hrdb_i,
    output logic       hwr_valid_o,
    input  logic       hwr_ready_i,
    output hwr_req_t   hwr_o,
    output logic       hwrb_valid_o,
    input  logic       hwrb_ready_i,
    output hwr_beat_t  hwrb_o,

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
    input  logic               m_buf_rlast_i
);

  `include "tn_assert.svh"

  // One worst chunk: 1,024 four-byte data blocks in 512 pieces
  localparam int unsigned POOL_DEPTH = 512;

  // ------------------------------------------------------------------
  // Buffer responses after reset
  // ------------------------------------------------------------------
  // The buffer port must take no B or R beat while we are in reset, so both
  // readies wait for a flag that sets on the first clock after reset. The
  // flag clocks itself in, because busy_o is high while it is low.
  logic run_q;
  logic buf_bvalid;
  logic buf_bready;
  logic buf_rvalid;
  logic buf_rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign buf_bvalid = m_buf_bvalid_i && run_q;
  assign buf_rvalid = m_buf_rvalid_i && run_q;
  assign m_buf_bready_o = buf_bready && run_q;
  assign m_buf_rready_o = buf_rready && run_q;

  // ------------------------------------------------------------------
  // Piece intake
  // ------------------------------------------------------------------
  logic   h2c_ready;
  logic   pool_ready;
  logic   pool_busy;
  logic   pool_idle;
  logic   piece_valid;
  logic   piece_ready;
  slot_t  piece_slot;
  hseg_t  piece_seg0;
  hseg_t  piece_seg1;
  baddr_t piece_base;
  logic   piece_more;
  logic   drop_valid;
  logic   drop_ready;
  slot_t  drop_slot;

  assign dmac_ready_o = dmac_i.h2c ? h2c_ready : pool_ready;

  tn_dma_pool #(
      .POOL_DEPTH(POOL_DEPTH)
  ) u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .ret_i        (ret_i),
      .busy_o       (pool_busy),
      .idle_o       (pool_idle),
      .move_en_i    (move_en_i),
      .in_valid_i   (dmac_valid_i && !dmac_i.h2c),
      .in_ready_o   (pool_ready),
      .in_slot_i    (dmac_i.slot),
      .in_seg0_i    (dmac_i.seg0),
      .in_seg1_i    (dmac_i.seg1),
      .in_base_i    (dmac_i.buf_addr),
      .in_more_i    (dmac_i.more),
      .dgo_valid_i  (dgo_valid_i),
      .dgo_ready_o  (dgo_ready_o),
      .dgo_i        (dgo_i),
      .piece_valid_o(piece_valid),
      .piece_ready_i(piece_ready),
      .piece_slot_o (piece_slot),
      .piece_seg0_o (piece_seg0),
      .piece_seg1_o (piece_seg1),
      .piece_base_o (piece_base),
      .piece_more_o (piece_more),
      .drop_valid_o (drop_valid),
      .drop_ready_i (drop_ready),
      .drop_slot_o  (drop_slot)
  );

  // ------------------------------------------------------------------
  // Movers
  // ------------------------------------------------------------------
  logic h2c_busy, h2c_idle, h2c_evt_valid, h2c_evt_ready;
  logic c2h_busy, c2h_idle, c2h_evt_valid, c2h_evt_ready;
  dma_evt_t h2c_evt;
  dma_evt_t c2h_evt;

  tn_dma_h2c u_h2c (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .ret_i          (ret_i),
      .busy_o         (h2c_busy),
      .idle_o         (h2c_idle),
      .hrd_en_i       (hrd_en_i),
      .move_en_i      (move_en_i),
      .chunk_valid_i  (dmac_valid_i && dmac_i.h2c),
      .chunk_ready_o  (h2c_ready),
      .chunk_slot_i   (dmac_i.slot),
      .chunk_seg0_i   (dmac_i.seg0),
      .chunk_seg1_i   (dmac_i.seg1),
      .chunk_base_i   (dmac_i.buf_addr),
      .chunk_more_i   (dmac_i.more),
      .chunk_status_i (dmac_i.status),
      .hrd_valid_o    (hrd_valid_o),
      .hrd_ready_i    (hrd_ready_i),
      .hrd_o          (hrd_o),
      .hrdb_valid_i   (hrdb_valid_i),
      .hrdb_ready_o   (hrdb_ready_o),
      .hrdb_i         (hrdb_i),
      .m_buf_awvalid_o(m_buf_awvalid_o),
      .m_buf_awready_i(m_buf_awready_i),
      .m_buf_awid_o   (m_buf_awid_o),
      .m_buf_awaddr_o (m_buf_awaddr_o),
      .m_buf_awlen_o  (m_buf_awlen_o),
      .m_buf_awsize_o (m_buf_awsize_o),
      .m_buf_awburst_o(m_buf_awburst_o),
      .m_buf_wvalid_o (m_buf_wvalid_o),
      .m_buf_wready_i (m_buf_wready_i),
      .m_buf_wdata_o  (m_buf_wdata_o),
      .m_buf_wstrb_o  (m_buf_wstrb_o),
      .m_buf_wlast_o  (m_buf_wlast_o),
      .m_buf_bvalid_i (buf_bvalid),
      .m_buf_bready_o (buf_bready),
      .m_buf_bid_i    (m_buf_bid_i),
      .m_buf_bresp_i  (m_buf_bresp_i),
      .evt_valid_o    (h2c_evt_valid),
      .evt_ready_i    (h2c_evt_ready),
      .evt_o          (h2c_evt)
  );

  tn_dma_c2h u_c2h (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .ret_i          (ret_i),
      .busy_o         (c2h_busy),
      .idle_o         (c2h_idle),
      .move_en_i      (move_en_i),
      .chunk_valid_i  (piece_valid),
      .chunk_ready_o  (piece_ready),
      .chunk_slot_i   (piece_slot),
      .chunk_seg0_i   (piece_seg0),
      .chunk_seg1_i   (piece_seg1),
      .chunk_base_i   (piece_base),
      .chunk_more_i   (piece_more),
      .hwr_valid_o    (hwr_valid_o),
      .hwr_ready_i    (hwr_ready_i),
      .hwr_o          (hwr_o),
      .hwrb_valid_o   (hwrb_valid_o),
      .hwrb_ready_i   (hwrb_ready_i),
      .hwrb_o         (hwrb_o),
      .m_buf_arvalid_o(m_buf_arvalid_o),
      .m_buf_arready_i(m_buf_arready_i),
      .m_buf_arid_o   (m_buf_arid_o),
      .m_buf_araddr_o (m_buf_araddr_o),
      .m_buf_arlen_o  (m_buf_arlen_o),
      .m_buf_arsize_o (m_buf_arsize_o),
      .m_buf_arburst_o(m_buf_arburst_o),
      .m_buf_rvalid_i (buf_rvalid),
      .m_buf_rready_o (buf_rready),
      .m_buf_rid_i    (m_buf_rid_i),
      .m_buf_rdata_i  (m_buf_rdata_i),
      .m_buf_rresp_i  (m_buf_rresp_i),
      .m_buf_rlast_i  (m_buf_rlast_i),
      .evt_valid_o    (c2h_evt_valid),
      .evt_ready_i    (c2h_evt_ready),
      .evt_o          (c2h_evt)
  );

  // ------------------------------------------------------------------
  // Events
  // ------------------------------------------------------------------
  // Drops share the c2h turn behind the mover, and the two directions
  // alternate when both wait
  logic evt_in_ready;
  logic evt_prefer_c2h_q;
  logic pick_c2h;
  logic c2h_side_valid;
  dma_evt_t c2h_side;
  logic [1:0] evt_count;

  assign c2h_side_valid = c2h_evt_valid || drop_valid;
  assign c2h_side = c2h_evt_valid ? c2h_evt : '{
          slot: drop_slot,
          h2c: 1'b0,
          status: STATUS_OK,
          drop: 1'b1
      };
  assign pick_c2h = c2h_side_valid && (!h2c_evt_valid || evt_prefer_c2h_q);
  assign c2h_evt_ready = evt_in_ready && pick_c2h;
  assign drop_ready = evt_in_ready && pick_c2h && !c2h_evt_valid;
  assign h2c_evt_ready = evt_in_ready && !pick_c2h;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_prefer_c2h_q <= 1'b0;
    end else if (clr_i) begin
      evt_prefer_c2h_q <= 1'b0;
    end else if (evt_in_ready && (c2h_side_valid || h2c_evt_valid)) begin
      evt_prefer_c2h_q <= !pick_c2h;
    end
  end

  tn_fifo #(
      .WIDTH($bits(dma_evt_t)),
      .DEPTH(2)
  ) u_evt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (c2h_side_valid || h2c_evt_valid),
      .in_ready_o (evt_in_ready),
      .in_data_i  (pick_c2h ? c2h_side : h2c_evt),
      .out_valid_o(devt_valid_o),
      .out_ready_i(devt_ready_i),
      .out_data_o (devt_o),
      .count_o    (evt_count)
  );

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = !run_q || h2c_busy || c2h_busy || pool_busy || devt_valid_o;
  assign idle_o = h2c_idle && c2h_idle && pool_idle && (evt_count == '0);

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(DevtStable, devt_valid_o, devt_ready_i, devt_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_KNOWN_IF(DmacKnown, dmac_valid_i, dmac_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DmacSlotInRange, dmac_valid_i, int'(dmac_i.slot) < int'(NUM_SLOTS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DgoSlotInRange, dgo_valid_i, int'(dgo_i.slot) < int'(NUM_SLOTS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(OnlyClosingPieceFails, dmac_valid_i && (dmac_i.status != STATUS_OK),
                  !dmac_i.more && (dmac_i.seg0.len == '0) && (dmac_i.seg1.len == '0), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DmacChunkFits, dmac_valid_i,
                  14'(dmac_i.seg0.len) + 14'(dmac_i.seg1.len) <= 14'(PAGE_BYTES), clk_i, rst_ni)

endmodule
