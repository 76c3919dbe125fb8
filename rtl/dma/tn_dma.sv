// Host data mover
//
// Host-to-slot chunks start as soon as they arrive. Slot-to-host chunks are
// parked in a per-slot descriptor RAM until the back end has filled the
// slot and tn_cmd sends dgo. Both directions report one event per chunk,
// merged here into the devt channel.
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

  typedef struct packed {
    hseg_t  seg0;
    hseg_t  seg1;
    baddr_t base;
  } desc_t;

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
  // Chunk intake
  // ------------------------------------------------------------------
  logic  h2c_ready;
  logic  desc_we;
  desc_t desc_in;
  desc_t desc_out;

  assign dmac_ready_o = dmac_i.h2c ? h2c_ready : 1'b1;
  assign desc_we = dmac_valid_i && !dmac_i.h2c;
  assign desc_in = '{seg0: dmac_i.seg0, seg1: dmac_i.seg1, base: dmac_i.buf_addr};

  // Slot-to-host descriptors wait here for dgo
  logic  go_valid_q;
  slot_t go_slot_q;
  logic  c2h_ready;
  logic  go_take;

  // Moves waiting for the planner
  // Every dgo is taken at once, into a queue with room for one move per slot.
  // A dgo held back by the planner would hold a back-end read response in
  // tn_cmd, and a back end that takes no descriptor while a response waits
  // would then never take the write descriptor that frees our event path.
  localparam int unsigned GO_COUNT_W = $clog2(NUM_SLOTS + 1);

  logic go_queue_valid;
  slot_t go_queue_slot;
  logic [GO_COUNT_W-1:0] go_queue_count;

  tn_fifo #(
      .WIDTH($bits(slot_t)),
      .DEPTH(NUM_SLOTS)
  ) u_go_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (dgo_valid_i),
      .in_ready_o (dgo_ready_o),
      .in_data_i  (dgo_i.slot),
      .out_valid_o(go_queue_valid),
      .out_ready_i(go_take),
      .out_data_o (go_queue_slot),
      .count_o    (go_queue_count)
  );

  assign go_take = go_queue_valid && (!go_valid_q || c2h_ready);

  tn_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (desc_we && !ret_i),
      .waddr_i(dmac_i.slot[$clog2(NUM_SLOTS)-1:0]),
      .wdata_i(desc_in),
      .re_i   (go_take && !ret_i),
      .raddr_i(go_queue_slot[$clog2(NUM_SLOTS)-1:0]),
      .rdata_o(desc_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_valid_q <= 1'b0;
    end else if (clr_i) begin
      go_valid_q <= 1'b0;
    end else if (go_take) begin
      go_valid_q <= 1'b1;
    end else if (c2h_ready) begin
      go_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_take) begin
      go_slot_q <= go_queue_slot;
    end
  end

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
      .chunk_valid_i  (go_valid_q),
      .chunk_ready_o  (c2h_ready),
      .chunk_slot_i   (go_slot_q),
      .chunk_seg0_i   (desc_out.seg0),
      .chunk_seg1_i   (desc_out.seg1),
      .chunk_base_i   (desc_out.base),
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
  // Alternate between the two sources when both wait
  logic evt_in_ready;
  logic evt_prefer_c2h_q;
  logic pick_c2h;
  logic [1:0] evt_count;

  assign pick_c2h = c2h_evt_valid && (!h2c_evt_valid || evt_prefer_c2h_q);
  assign c2h_evt_ready = evt_in_ready && pick_c2h;
  assign h2c_evt_ready = evt_in_ready && !pick_c2h;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_prefer_c2h_q <= 1'b0;
    end else if (clr_i) begin
      evt_prefer_c2h_q <= 1'b0;
    end else if (evt_in_ready && (c2h_evt_valid || h2c_evt_valid)) begin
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
      .in_valid_i (c2h_evt_valid || h2c_evt_valid),
      .in_ready_o (evt_in_ready),
      .in_data_i  (pick_c2h ? c2h_evt : h2c_evt),
      .out_valid_o(devt_valid_o),
      .out_ready_i(devt_ready_i),
      .out_data_o (devt_o),
      .count_o    (evt_count)
  );

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = !run_q || h2c_busy || c2h_busy || go_queue_valid || go_valid_q || devt_valid_o;
  assign idle_o = h2c_idle && c2h_idle && (go_queue_count == '0) && !go_valid_q && (evt_count == '0);

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(DevtStable, devt_valid_o, devt_ready_i, devt_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_KNOWN_IF(DmacKnown, dmac_valid_i, dmac_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DmacSlotInRange, dmac_valid_i, int'(dmac_i.slot) < int'(NUM_SLOTS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DgoSlotInRange, dgo_valid_i, int'(dgo_i.slot) < int'(NUM_SLOTS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DgoQueueHasRoom, dgo_valid_i, dgo_ready_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DmacChunkFits, dmac_valid_i,
                  14'(dmac_i.seg0.len) + 14'(dmac_i.seg1.len) <= 14'(PAGE_BYTES), clk_i, rst_ni)

endmodule
