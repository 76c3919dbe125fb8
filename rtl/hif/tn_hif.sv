// Host AXI4 master shared by the read and write clients
module tn_hif
  import tn_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic ret_i,
    output logic busy_o,
    output logic idle_o,

    // Read clients
    input  logic      sqf_rd_valid_i,
    output logic      sqf_rd_ready_o,
    input  hrd_req_t  sqf_rd_i,
    output logic      sqf_rdb_valid_o,
    input  logic      sqf_rdb_ready_i,
    output hrd_beat_t sqf_rdb_o,
    input  logic      prp_rd_valid_i,
    output logic      prp_rd_ready_o,
    input  hrd_req_t  prp_rd_i,
    output logic      prp_rdb_valid_o,
    input  logic      prp_rdb_ready_i,
    output hrd_beat_t prp_rdb_o,
    input  logic      dma_rd_valid_i,
    output logic      dma_rd_ready_o,
    input  hrd_req_t  dma_rd_i,
    output logic      dma_rdb_valid_o,
    input  logic      dma_rdb_ready_i,
    output hrd_beat_t dma_rdb_o,

    // Write clients
    input  logic      dma_wr_valid_i,
    output logic      dma_wr_ready_o,
    input  hwr_req_t  dma_wr_i,
    input  logic      dma_wrb_valid_i,
    output logic      dma_wrb_ready_o,
    input  hwr_beat_t dma_wrb_i,
    input  logic      cq_wr_valid_i,
    output logic      cq_wr_ready_o,
    input  hwr_req_t  cq_wr_i,
    input  logic      cq_wrb_valid_i,
    output logic      cq_wrb_ready_o,
    input  hwr_beat_t cq_wrb_i,
    input  logic      irq_wr_valid_i,
    output logic      irq_wr_ready_o,
    input  hwr_req_t  irq_wr_i,
    input  logic      irq_wrb_valid_i,
    output logic      irq_wrb_ready_o,
    input  hwr_beat_t irq_wrb_i,

    // Host memory AXI4 master
    output logic               m_host_awvalid_o,
    input  logic               m_host_awready_i,
    output logic [  RID_W-1:0] m_host_awid_o,
    output logic [HADDR_W-1:0] m_host_awaddr_o,
    output logic [        7:0] m_host_awlen_o,
    output logic [        2:0] m_host_awsize_o,
    output logic [        1:0] m_host_awburst_o,
    output logic               m_host_wvalid_o,
    input  logic               m_host_wready_i,
    output logic [ DATA_W-1:0] m_host_wdata_o,
    output logic [ STRB_W-1:0] m_host_wstrb_o,
    output logic               m_host_wlast_o,
    input  logic               m_host_bvalid_i,
    output logic               m_host_bready_o,
    input  logic [  RID_W-1:0] m_host_bid_i,
    input  logic [        1:0] m_host_bresp_i,
    output logic               m_host_arvalid_o,
    input  logic               m_host_arready_i,
    output logic [  RID_W-1:0] m_host_arid_o,
    output logic [HADDR_W-1:0] m_host_araddr_o,
    output logic [        7:0] m_host_arlen_o,
    output logic [        2:0] m_host_arsize_o,
    output logic [        1:0] m_host_arburst_o,
    input  logic               m_host_rvalid_i,
    output logic               m_host_rready_o,
    input  logic [  RID_W-1:0] m_host_rid_i,
    input  logic [ DATA_W-1:0] m_host_rdata_i,
    input  logic [        1:0] m_host_rresp_i,
    input  logic               m_host_rlast_i,
    input  logic               m_host_ruser_i,

    // Firmware events
    output logic evt_host_wr_err_o,
    output logic evt_stray_o
);

  `include "tn_assert.svh"

  logic run_q;
  logic rd_busy, rd_idle, rd_stray;
  logic wr_busy, wr_idle, wr_stray;

  // Every ready to the host stays low until the first clock after reset.
  // The flag clocks itself in, because busy_o is high while it is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  tn_hif_rd u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .ret_i           (ret_i),
      .run_i           (run_q),
      .busy_o          (rd_busy),
      .idle_o          (rd_idle),
      .sqf_rd_valid_i  (sqf_rd_valid_i),
      .sqf_rd_ready_o  (sqf_rd_ready_o),
      .sqf_rd_i        (sqf_rd_i),
      .sqf_rdb_valid_o (sqf_rdb_valid_o),
      .sqf_rdb_ready_i (sqf_rdb_ready_i),
      .sqf_rdb_o       (sqf_rdb_o),
      .prp_rd_valid_i  (prp_rd_valid_i),
      .prp_rd_ready_o  (prp_rd_ready_o),
      .prp_rd_i        (prp_rd_i),
      .prp_rdb_valid_o (prp_rdb_valid_o),
      .prp_rdb_ready_i (prp_rdb_ready_i),
      .prp_rdb_o       (prp_rdb_o),
      .dma_rd_valid_i  (dma_rd_valid_i),
      .dma_rd_ready_o  (dma_rd_ready_o),
      .dma_rd_i        (dma_rd_i),
      .dma_rdb_valid_o (dma_rdb_valid_o),
      .dma_rdb_ready_i (dma_rdb_ready_i),
      .dma_rdb_o       (dma_rdb_o),
      .m_host_arvalid_o(m_host_arvalid_o),
      .m_host_arready_i(m_host_arready_i),
      .m_host_arid_o   (m_host_arid_o),
      .m_host_araddr_o (m_host_araddr_o),
      .m_host_arlen_o  (m_host_arlen_o),
      .m_host_arsize_o (m_host_arsize_o),
      .m_host_arburst_o(m_host_arburst_o),
      .m_host_rvalid_i (m_host_rvalid_i),
      .m_host_rready_o (m_host_rready_o),
      .m_host_rid_i    (m_host_rid_i),
      .m_host_rdata_i  (m_host_rdata_i),
      .m_host_rresp_i  (m_host_rresp_i),
      .m_host_rlast_i  (m_host_rlast_i),
      .m_host_ruser_i  (m_host_ruser_i),
      .evt_stray_o     (rd_stray)
  );

  tn_hif_wr u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .run_i            (run_q),
      .busy_o           (wr_busy),
      .idle_o           (wr_idle),
      .dma_wr_valid_i   (dma_wr_valid_i),
      .dma_wr_ready_o   (dma_wr_ready_o),
      .dma_wr_i         (dma_wr_i),
      .dma_wrb_valid_i  (dma_wrb_valid_i),
      .dma_wrb_ready_o  (dma_wrb_ready_o),
      .dma_wrb_i        (dma_wrb_i),
      .cq_wr_valid_i    (cq_wr_valid_i),
      .cq_wr_ready_o    (cq_wr_ready_o),
      .cq_wr_i          (cq_wr_i),
      .cq_wrb_valid_i   (cq_wrb_valid_i),
      .cq_wrb_ready_o   (cq_wrb_ready_o),
      .cq_wrb_i         (cq_wrb_i),
      .irq_wr_valid_i   (irq_wr_valid_i),
      .irq_wr_ready_o   (irq_wr_ready_o),
      .irq_wr_i         (irq_wr_i),
      .irq_wrb_valid_i  (irq_wrb_valid_i),
      .irq_wrb_ready_o  (irq_wrb_ready_o),
      .irq_wrb_i        (irq_wrb_i),
      .m_host_awvalid_o (m_host_awvalid_o),
      .m_host_awready_i (m_host_awready_i),
      .m_host_awid_o    (m_host_awid_o),
      .m_host_awaddr_o  (m_host_awaddr_o),
      .m_host_awlen_o   (m_host_awlen_o),
      .m_host_awsize_o  (m_host_awsize_o),
      .m_host_awburst_o (m_host_awburst_o),
      .m_host_wvalid_o  (m_host_wvalid_o),
      .m_host_wready_i  (m_host_wready_i),
      .m_host_wdata_o   (m_host_wdata_o),
      .m_host_wstrb_o   (m_host_wstrb_o),
      .m_host_wlast_o   (m_host_wlast_o),
      .m_host_bvalid_i  (m_host_bvalid_i),
      .m_host_bready_o  (m_host_bready_o),
      .m_host_bid_i     (m_host_bid_i),
      .m_host_bresp_i   (m_host_bresp_i),
      .evt_host_wr_err_o(evt_host_wr_err_o),
      .evt_stray_o      (wr_stray)
  );

  // R and B strays can meet in one cycle, and the firmware event is one bit
  assign evt_stray_o = rd_stray || wr_stray;

  assign busy_o = !run_q || rd_busy || wr_busy;
  assign idle_o = rd_idle && wr_idle;

  // Checks
  // A clear while a burst is open would leave the host port mid-transaction
  `TN_ASSERT_IMPL(ClearOnlyWhenIdle, clr_i, idle_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(IdleMeansQuiet, idle_o,
                  !m_host_arvalid_o && !m_host_awvalid_o && !m_host_wvalid_o, clk_i, rst_ni)

endmodule
