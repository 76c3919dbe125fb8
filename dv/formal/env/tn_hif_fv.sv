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

    // tn_irq withdraws a message request whose vector was masked while it
    // waited, so only the DMA and CQ requests are held until taken
    if (c != 2) begin : g_hold_req
      tn_fv_hold #($bits(
          hwr_req_t
      )) u_hold_req (
          .clk_i  (clk_i),
          .rst_ni (rst_ni && !clr_i),
          .valid_i(wr_valid_i[c]),
          .ready_i(wr_ready[c]),
          .data_i (wr_i[c])
      );
    end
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

  // ------------------------------------------------------------------
  // Induction invariants
  // ------------------------------------------------------------------
  // These tie the checker's queues and our writers to the request ring and
  // the W FIFO of tn_hif_wr, so that the order rules close by induction.
  // They read both by hierarchical name, so a renamed signal fails the task
  // at elaboration. The ring pointers carry a wrap bit. When W is ahead, the
  // W pointer is one past the AW pointer and the burst at the AW pointer has
  // left its writer.
  localparam int unsigned RING = 4;
  localparam int unsigned WRITERS = 3;

  typedef logic [2:0] ring_ptr_t;
  typedef logic [1:0] ring_idx_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_entry_t;

  typedef struct packed {
    logic [1:0] client;
    hwr_req_t   req;
  } burst_t;

  ring_ptr_t accept_ptr, aw_ptr, w_ptr;
  ring_ptr_t wait_aw, wait_w, ring_used, wait_w_open;
  logic w_ahead, aw_valid;
  ring_idx_t [RING-1:0] ring_slot;
  logic [RING-1:0][1:0] ring_client;
  haddr_t [RING-1:0] ring_addr;
  blen_t [RING-1:0] ring_len;

  assign accept_ptr = u_hif.u_wr.accept_ptr_q;
  assign aw_ptr = u_hif.u_wr.aw_ptr_q;
  assign w_ptr = u_hif.u_wr.w_ptr_q;
  assign wait_aw = accept_ptr - aw_ptr;
  assign wait_w = aw_ptr - w_ptr;
  assign ring_used = accept_ptr - w_ptr;
  assign w_ahead = u_hif.u_wr.w_ahead_q;
  assign aw_valid = m_host_awvalid;
  assign wait_w_open = w_ahead ? '0 : wait_w;

  // Ring entries in age order from the W pointer
  always_comb begin
    for (int unsigned k = 0; k < RING; k++) begin
      ring_slot[k] = ring_idx_t'(w_ptr) + ring_idx_t'(k);
      ring_client[k] = 2'(u_hif.u_wr.ring_client_q[ring_slot[k]]);
      ring_addr[k] = u_hif.u_wr.ring_addr_q[ring_slot[k]];
      ring_len[k] = u_hif.u_wr.ring_len_q[ring_slot[k]];
    end
  end

  // The checker's W bursts: its issued queue, then the accepted head while
  // W is open on it
  logic acc_w_open;
  logic [2:0] w_list_cnt;
  burst_t [1:0] w_list;

  always_comb begin
    acc_w_open = !u_chk.w_ahead_q && u_chk.acc_cnt_q != '0 && aw_valid;
    w_list_cnt = 3'(u_chk.iss_cnt_q) + 3'(acc_w_open);
    w_list[0] = u_chk.iss_cnt_q != '0 ? u_chk.iss_q[0] : u_chk.acc_q[0];
    w_list[1] = u_chk.iss_cnt_q > 4'd1 ? u_chk.iss_q[1]
        : (u_chk.iss_cnt_q == 4'd1 ? u_chk.acc_q[0] : u_chk.acc_q[1]);
  end

  // W FIFO entries in order, with the burst of the checker's W list and
  // the client beat each one stands for
  logic [1:0] w_count;
  w_entry_t [1:0] w_entry;
  logic [1:0] w_held, w_last;
  logic [1:0] w_burst, w_pos;
  logic [1:0][1:0] w_client;
  blen_t [1:0] w_index;
  logic [1:0] w_closed;

  always_comb begin
    w_count = u_hif.u_wr.u_w_fifo.count_q;
    w_entry[0] = u_hif.u_wr.u_w_fifo.mem_q[u_hif.u_wr.u_w_fifo.rptr_q];
    w_entry[1] = u_hif.u_wr.u_w_fifo.mem_q[!u_hif.u_wr.u_w_fifo.rptr_q];
    w_held = {w_count == 2'd2, w_count != '0};
    w_last = {w_entry[1].last, w_entry[0].last};
    w_burst[0] = 1'b0;
    w_burst[1] = w_last[0];
    w_index[0] = u_chk.w_idx_q;
    w_index[1] = w_last[0] ? '0 : u_chk.w_idx_q + 1'b1;
    for (int unsigned j = 0; j < 2; j++) begin
      w_client[j] = w_list[w_burst[j]].client;
    end
    w_pos[0] = 1'b0;
    w_pos[1] = w_client[1] == w_client[0];
    w_closed = 2'(w_held[0] && w_last[0]) + 2'(w_held[1] && w_last[1]);
  end

  // Stored beats and addresses keep the zeros of the writers' labels, which
  // spares the solver the full lanes
  logic narrow_ok;

  always_comb begin
    narrow_ok = 1'b1;
    for (int unsigned j = 0; j < 2; j++) begin
      if (w_held[j]) begin
        narrow_ok &= w_entry[j].data[DATA_W-1:LANE_BITS] == '0 && w_entry[j].strb[STRB_W-1:2] == '0;
      end
    end
    for (int unsigned c = 0; c < WRITERS; c++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        if (3'(k) < u_chk.beat_cnt_q[c]) begin
          narrow_ok &= u_chk.beat_q[c][k].data[DATA_W-1:LANE_BITS] == '0
              && u_chk.beat_q[c][k].strb[STRB_W-1:2] == '0;
        end
      end
    end
    for (int unsigned k = 0; k < RING; k++) begin
      if (ring_ptr_t'(k) < ring_used) begin
        narrow_ok &= ring_addr[k][62:16] == '0;
      end
    end
    for (int unsigned k = 0; k < 8; k++) begin
      if (4'(k) < u_chk.acc_cnt_q) begin
        narrow_ok &= u_chk.acc_q[k].req.addr[62:16] == '0;
      end
      if (4'(k) < u_chk.iss_cnt_q) begin
        narrow_ok &= u_chk.iss_q[k].req.addr[62:16] == '0;
      end
    end
  end

  logic ring_ok, queue_ok, fifo_ok, writer_ok;

  always_comb begin
    ring_ok = u_chk.acc_cnt_q == 4'(wait_aw)
        && u_chk.iss_cnt_q + 4'(w_ahead && w_count != '0) == 4'(wait_w_open) + 4'(w_closed)
        && u_chk.w_ahead_q == (w_ahead && w_count == '0)
        && w_count <= 2'd2
        && u_hif.u_wr.u_w_fifo.wptr_q == (u_hif.u_wr.u_w_fifo.rptr_q ^ w_count[0]);
    if (w_ahead) begin
      ring_ok &= wait_w == '1 && wait_aw != '0 && wait_aw <= ring_ptr_t'(RING) && aw_valid
          && ring_client[RING-1] < 2'(WRITERS);
    end else begin
      ring_ok &= ring_used <= ring_ptr_t'(RING) && wait_w <= ring_used;
    end
    for (int unsigned k = 0; k < RING; k++) begin
      if (ring_ptr_t'(k) < ring_used) begin
        ring_ok &= ring_client[k] < 2'(WRITERS);
      end
    end

    // Messages waiting for AW, counted by tn_hif_wr
    begin
      logic [2:0] msg_queued;
      msg_queued = '0;
      for (int unsigned k = 0; k < RING; k++) begin
        if (ring_ptr_t'(k) < wait_aw && u_chk.acc_q[k].client == 2'd2) begin
          msg_queued = msg_queued + 1'b1;
        end
      end
      ring_ok &= 3'(u_hif.u_wr.msg_wait_q) == msg_queued && msg_queued <= 3'd2;
    end

    // Registered decisions of tn_hif_wr
    ring_ok &= u_hif.u_wr.w_open_q == (!w_ahead && (wait_w != '0 || aw_valid))
        && u_hif.u_wr.ring_full_q == ((accept_ptr - (w_ahead ? aw_ptr : w_ptr))
        == ring_ptr_t'(RING));

    // Accepted requests from the AW pointer, issued bursts from the W pointer
    queue_ok = 1'b1;
    for (int unsigned k = 0; k < RING; k++) begin
      if (ring_ptr_t'(k) < wait_aw) begin
        queue_ok &= u_chk.acc_q[k].client == ring_client[ring_idx_t'(wait_w) + ring_idx_t'(k)]
            && u_chk.acc_q[k].req.addr == ring_addr[ring_idx_t'(wait_w) + ring_idx_t'(k)]
            && u_chk.acc_q[k].req.len == ring_len[ring_idx_t'(wait_w) + ring_idx_t'(k)];
      end
      if (ring_ptr_t'(k) < wait_w_open) begin
        queue_ok &= u_chk.iss_q[3'(k) + 3'(w_closed)].client == ring_client[k]
            && u_chk.iss_q[3'(k) + 3'(w_closed)].req.addr == ring_addr[k]
            && u_chk.iss_q[3'(k) + 3'(w_closed)].req.len == ring_len[k];
      end
    end
    queue_ok &= w_list_cnt != '0 || u_chk.w_idx_q == '0;
    queue_ok &= w_list_cnt == '0 || u_chk.w_idx_q <= w_list[0].req.len;

    // Each FIFO entry is the next client beat of its burst, and the RTL beat
    // count is the number of entries taken for the burst at the W pointer
    fifo_ok = 1'b1;
    for (int unsigned j = 0; j < 2; j++) begin
      if (w_held[j]) begin
        fifo_ok &= w_list_cnt > 3'(w_burst[j]) && w_client[j] < 2'(WRITERS)
            && w_entry[j].last == (w_index[j] == w_list[w_burst[j]].req.len)
            && w_index[j] <= w_list[w_burst[j]].req.len
            && u_chk.beat_q[w_client[j]][w_pos[j]].data == w_entry[j].data
            && u_chk.beat_q[w_client[j]][w_pos[j]].strb == w_entry[j].strb;
      end
    end
    for (int unsigned c = 0; c < WRITERS; c++) begin
      fifo_ok &= u_chk.beat_cnt_q[c] == 3'(w_held[0] && w_client[0] == 2'(c))
          + 3'(w_held[1] && w_client[1] == 2'(c));
    end
    if (w_closed == '0) begin
      fifo_ok &= u_hif.u_wr.beat_q == u_chk.w_idx_q + blen_t'(w_count);
      fifo_ok &= (u_chk.w_idx_q == '0 && w_count == '0) || (!w_ahead && (wait_w != '0 || aw_valid));
    end else if (w_held[1] && w_last[0] && !w_last[1]) begin
      fifo_ok &= u_hif.u_wr.beat_q == 4'd1 && !w_ahead && (wait_w != '0 || aw_valid);
    end else begin
      fifo_ok &= u_hif.u_wr.beat_q == '0;
    end

    // Each writer's open requests are its ring entries in order, and its
    // beat index counts the beats taken of the one at the W pointer
    writer_ok = 1'b1;
    for (int unsigned c = 0; c < WRITERS; c++) begin
      logic [2:0] rank;
      rank = '0;
      for (int unsigned k = 0; k < RING; k++) begin
        if (ring_ptr_t'(k) < ring_used && ring_client[k] == 2'(c)) begin
          writer_ok &= rank < 3'(PEND_MAX) && pend_len_q[c][rank[0]] == ring_len[k];
          rank = rank + 1'b1;
        end
      end
      writer_ok &= 3'(pend_q[c]) == rank;
      writer_ok &= beat_idx_q[c] == ((ring_used != '0 && ring_client[0] == 2'(c)) ?
          u_hif.u_wr.beat_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RingMatchesCounts : assert (ring_ok);
      QueuesMatchRing : assert (queue_ok);
      WFifoMatchesBeats : assert (fifo_ok);
      WritersMatchRing : assert (writer_ok);
      StoredLanesNarrow : assert (narrow_ok);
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
