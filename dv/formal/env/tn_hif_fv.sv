// Proof harness for the tn_hif write side: three free writers and a free host
module tn_hif_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic      [2:0] wr_valid_i,
    input hwr_req_t  [2:0] wr_i,
    input logic      [2:0] wrb_valid_i,
    input hwr_beat_t [2:0] wrb_i,

    input logic             m_host_awready_i,
    input logic             m_host_wready_i,
    input logic             m_host_bvalid_i,
    input logic [RID_W-1:0] m_host_bid_i,
    input logic [      1:0] m_host_bresp_i,
    input logic             m_host_arready_i
);

  localparam int unsigned PEND_MAX = 2;

  // tn_hif only moves the data, so a 16-bit label per beat is enough to tell
  // beats apart and keeps the solver away from the full 256-bit lanes.
  localparam int unsigned LANE_BITS = 16;

  logic [2:0] wr_ready;
  logic [2:0] wrb_ready;

  // Outputs of the unit
  logic busy, idle;
  logic sqf_rd_ready, sqf_rdb_valid, prp_rd_ready, prp_rdb_valid, dma_rd_ready, dma_rdb_valid;
  hrd_beat_t sqf_rdb, prp_rdb, dma_rdb;
  logic m_host_awvalid, m_host_wvalid, m_host_wlast, m_host_bready, m_host_arvalid, m_host_rready;
  logic [RID_W-1:0] m_host_awid, m_host_arid;
  logic [HADDR_W-1:0] m_host_awaddr, m_host_araddr;
  logic [7:0] m_host_awlen, m_host_arlen;
  logic [2:0] m_host_awsize, m_host_arsize;
  logic [1:0] m_host_awburst, m_host_arburst;
  logic [DATA_W-1:0] m_host_wdata;
  logic [STRB_W-1:0] m_host_wstrb;
  logic evt_host_wr_err, evt_stray;

  tn_hif u_hif (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .ret_i            (1'b0),
      .busy_o           (busy),
      .idle_o           (idle),
      .sqf_rd_valid_i   (1'b0),
      .sqf_rd_ready_o   (sqf_rd_ready),
      .sqf_rd_i         ('0),
      .sqf_rdb_valid_o  (sqf_rdb_valid),
      .sqf_rdb_ready_i  (1'b1),
      .sqf_rdb_o        (sqf_rdb),
      .prp_rd_valid_i   (1'b0),
      .prp_rd_ready_o   (prp_rd_ready),
      .prp_rd_i         ('0),
      .prp_rdb_valid_o  (prp_rdb_valid),
      .prp_rdb_ready_i  (1'b1),
      .prp_rdb_o        (prp_rdb),
      .dma_rd_valid_i   (1'b0),
      .dma_rd_ready_o   (dma_rd_ready),
      .dma_rd_i         ('0),
      .dma_rdb_valid_o  (dma_rdb_valid),
      .dma_rdb_ready_i  (1'b1),
      .dma_rdb_o        (dma_rdb),
      .dma_wr_valid_i   (wr_valid_i[0]),
      .dma_wr_ready_o   (wr_ready[0]),
      .dma_wr_i         (wr_i[0]),
      .dma_wrb_valid_i  (wrb_valid_i[0]),
      .dma_wrb_ready_o  (wrb_ready[0]),
      .dma_wrb_i        (wrb_i[0]),
      .cq_wr_valid_i    (wr_valid_i[1]),
      .cq_wr_ready_o    (wr_ready[1]),
      .cq_wr_i          (wr_i[1]),
      .cq_wrb_valid_i   (wrb_valid_i[1]),
      .cq_wrb_ready_o   (wrb_ready[1]),
      .cq_wrb_i         (wrb_i[1]),
      .irq_wr_valid_i   (wr_valid_i[2]),
      .irq_wr_ready_o   (wr_ready[2]),
      .irq_wr_i         (wr_i[2]),
      .irq_wrb_valid_i  (wrb_valid_i[2]),
      .irq_wrb_ready_o  (wrb_ready[2]),
      .irq_wrb_i        (wrb_i[2]),
      .m_host_awvalid_o (m_host_awvalid),
      .m_host_awready_i (m_host_awready_i),
      .m_host_awid_o    (m_host_awid),
      .m_host_awaddr_o  (m_host_awaddr),
      .m_host_awlen_o   (m_host_awlen),
      .m_host_awsize_o  (m_host_awsize),
      .m_host_awburst_o (m_host_awburst),
      .m_host_wvalid_o  (m_host_wvalid),
      .m_host_wready_i  (m_host_wready_i),
      .m_host_wdata_o   (m_host_wdata),
      .m_host_wstrb_o   (m_host_wstrb),
      .m_host_wlast_o   (m_host_wlast),
      .m_host_bvalid_i  (m_host_bvalid_i),
      .m_host_bready_o  (m_host_bready),
      .m_host_bid_i     (m_host_bid_i),
      .m_host_bresp_i   (m_host_bresp_i),
      .m_host_arvalid_o (m_host_arvalid),
      .m_host_arready_i (m_host_arready_i),
      .m_host_arid_o    (m_host_arid),
      .m_host_araddr_o  (m_host_araddr),
      .m_host_arlen_o   (m_host_arlen),
      .m_host_arsize_o  (m_host_arsize),
      .m_host_arburst_o (m_host_arburst),
      .m_host_rvalid_i  (1'b0),
      .m_host_rready_o  (m_host_rready),
      .m_host_rid_i     ('0),
      .m_host_rdata_i   ('0),
      .m_host_rresp_i   ('0),
      .m_host_rlast_i   (1'b0),
      .m_host_ruser_i   (1'b0),
      .evt_host_wr_err_o(evt_host_wr_err),
      .evt_stray_o      (evt_stray)
  );

  tn_hwr_order_chk u_chk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .dma_wr_valid_i  (wr_valid_i[0]),
      .dma_wr_ready_i  (wr_ready[0]),
      .dma_wr_i        (wr_i[0]),
      .dma_wrb_valid_i (wrb_valid_i[0]),
      .dma_wrb_ready_i (wrb_ready[0]),
      .dma_wrb_i       (wrb_i[0]),
      .cq_wr_valid_i   (wr_valid_i[1]),
      .cq_wr_ready_i   (wr_ready[1]),
      .cq_wr_i         (wr_i[1]),
      .cq_wrb_valid_i  (wrb_valid_i[1]),
      .cq_wrb_ready_i  (wrb_ready[1]),
      .cq_wrb_i        (wrb_i[1]),
      .irq_wr_valid_i  (wr_valid_i[2]),
      .irq_wr_ready_i  (wr_ready[2]),
      .irq_wr_i        (wr_i[2]),
      .irq_wrb_valid_i (wrb_valid_i[2]),
      .irq_wrb_ready_i (wrb_ready[2]),
      .irq_wrb_i       (wrb_i[2]),
      .m_host_awvalid_i(m_host_awvalid),
      .m_host_awready_i(m_host_awready_i),
      .m_host_awid_i   (m_host_awid),
      .m_host_awaddr_i (m_host_awaddr),
      .m_host_awlen_i  (m_host_awlen),
      .m_host_awsize_i (m_host_awsize),
      .m_host_awburst_i(m_host_awburst),
      .m_host_wvalid_i (m_host_wvalid),
      .m_host_wready_i (m_host_wready_i),
      .m_host_wdata_i  (m_host_wdata),
      .m_host_wstrb_i  (m_host_wstrb),
      .m_host_wlast_i  (m_host_wlast)
  );

  // Writers: a request with every beat in hand, then exactly len + 1 beats
  logic [2:0][1:0] pend_q;
  blen_t [2:0][PEND_MAX-1:0] pend_len_q;
  blen_t [2:0] beat_idx_q;

  for (genvar c = 0; c < 3; c++) begin : g_writer
    logic req_fire;
    logic beat_fire;
    logic beat_done;

    assign req_fire  = wr_valid_i[c] && wr_ready[c];
    assign beat_fire = wrb_valid_i[c] && wrb_ready[c];
    assign beat_done = beat_fire && wrb_i[c].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[c] <= '0;
        beat_idx_q[c] <= '0;
      end else if (clr_i) begin
        pend_q[c] <= '0;
        beat_idx_q[c] <= '0;
      end else begin
        pend_q[c] <= pend_q[c] + 2'(req_fire) - 2'(beat_done);
        if (beat_fire) begin
          beat_idx_q[c] <= beat_done ? '0 : beat_idx_q[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (beat_done) begin
        pend_len_q[c][0] <= pend_len_q[c][1];
      end
      if (req_fire) begin
        pend_len_q[c][(beat_done&&pend_q[c]!='0)?pend_q[c]-1'b1 : pend_q[c]] <= wr_i[c].len;
      end
    end

    tn_fv_hold #($bits(
        hwr_req_t
    )) u_hold_req (
        .clk_i  (clk_i),
        .rst_ni (rst_ni && !clr_i),
        .valid_i(wr_valid_i[c]),
        .ready_i(wr_ready[c]),
        .data_i (wr_i[c])
    );
    tn_fv_hold #($bits(
        hwr_beat_t
    )) u_hold_beat (
        .clk_i  (clk_i),
        .rst_ni (rst_ni && !clr_i),
        .valid_i(wrb_valid_i[c]),
        .ready_i(wrb_ready[c]),
        .data_i (wrb_i[c])
    );

    always_comb begin
      if (rst_ni) begin
        assume (!wr_valid_i[c] || pend_q[c] < 2'(PEND_MAX));
        assume (!wrb_valid_i[c] || pend_q[c] != '0);
        assume (!wrb_valid_i[c] || wrb_i[c].last == (beat_idx_q[c] == pend_len_q[c][0]));
        assume (!wrb_valid_i[c] || (wrb_i[c].data[DATA_W-1:LANE_BITS] == '0
            && wrb_i[c].strb[STRB_W-1:2] == '0));
        assume (!wr_valid_i[c] || wr_i[c].addr[62:16] == '0);
        assume (!wr_valid_i[c] || (wr_i[c].len < 4'd8
            && wr_i[c].addr[PAGE_SHIFT-1:0] + {wr_i[c].len, 5'd0} < 13'(PAGE_BYTES)));
      end
    end
  end

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Clear only when every writer is quiet
  always_comb begin
    assume (!clr_i || (pend_q == '0 && wr_valid_i == '0 && wrb_valid_i == '0));
  end

endmodule
