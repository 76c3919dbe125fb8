// Host write order at the tn_hif ports
//
// Write requests of tn_dma, tn_cq and tn_irq are queued in the order tn_hif
// accepts them, and each AW must take the oldest one. The beats of every
// client are queued as they are taken, and each W beat must be the next
// beat of the client that owns the oldest burst still open on W, with WLAST
// on its last. W may lead its AW handshake by at most the one burst whose AW
// is presented. Requests accepted in one cycle are queued in client order
// (dma, cq, irq), because the order between them is free.
module tn_hwr_order_chk
  import tn_pkg::*;
#(
    parameter int unsigned REQ_DEPTH  = 8,
    parameter int unsigned BEAT_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic      dma_wr_valid_i,
    input logic      dma_wr_ready_i,
    input hwr_req_t  dma_wr_i,
    input logic      dma_wrb_valid_i,
    input logic      dma_wrb_ready_i,
    input hwr_beat_t dma_wrb_i,
    input logic      cq_wr_valid_i,
    input logic      cq_wr_ready_i,
    input hwr_req_t  cq_wr_i,
    input logic      cq_wrb_valid_i,
    input logic      cq_wrb_ready_i,
    input hwr_beat_t cq_wrb_i,
    input logic      irq_wr_valid_i,
    input logic      irq_wr_ready_i,
    input hwr_req_t  irq_wr_i,
    input logic      irq_wrb_valid_i,
    input logic      irq_wrb_ready_i,
    input hwr_beat_t irq_wrb_i,

    input logic               m_host_awvalid_i,
    input logic               m_host_awready_i,
    input logic [  RID_W-1:0] m_host_awid_i,
    input logic [HADDR_W-1:0] m_host_awaddr_i,
    input logic [        7:0] m_host_awlen_i,
    input logic [        2:0] m_host_awsize_i,
    input logic [        1:0] m_host_awburst_i,
    input logic               m_host_wvalid_i,
    input logic               m_host_wready_i,
    input logic [ DATA_W-1:0] m_host_wdata_i,
    input logic [ STRB_W-1:0] m_host_wstrb_i,
    input logic               m_host_wlast_i
);

  localparam int unsigned CLIENTS = 3;
  localparam int unsigned REQ_W = $clog2(REQ_DEPTH);
  localparam int unsigned BEAT_W = $clog2(BEAT_DEPTH);

  typedef struct packed {
    logic [1:0] client;
    hwr_req_t   req;
  } acc_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
  } beat_t;

  logic [CLIENTS-1:0] req_fire;
  logic [CLIENTS-1:0] beat_fire;
  hwr_req_t [CLIENTS-1:0] req_in;
  hwr_beat_t [CLIENTS-1:0] beat_in;

  assign req_fire = {
    irq_wr_valid_i && irq_wr_ready_i,
    cq_wr_valid_i && cq_wr_ready_i,
    dma_wr_valid_i && dma_wr_ready_i
  };
  assign beat_fire = {
    irq_wrb_valid_i && irq_wrb_ready_i,
    cq_wrb_valid_i && cq_wrb_ready_i,
    dma_wrb_valid_i && dma_wrb_ready_i
  };
  assign req_in = {irq_wr_i, cq_wr_i, dma_wr_i};
  assign beat_in = {irq_wrb_i, cq_wrb_i, dma_wrb_i};

  // Accepted and issued bursts, and each client's beats
  acc_t [REQ_DEPTH-1:0] acc_q, acc_d;
  logic [REQ_W:0] acc_cnt_q, acc_cnt_d;
  acc_t [REQ_DEPTH-1:0] iss_q, iss_d;
  logic [REQ_W:0] iss_cnt_q, iss_cnt_d;
  beat_t [CLIENTS-1:0][BEAT_DEPTH-1:0] beat_q, beat_d;
  logic [CLIENTS-1:0][BEAT_W:0] beat_cnt_q, beat_cnt_d;
  blen_t w_idx_q, w_idx_d;
  logic w_ahead_q, w_ahead_d;
  logic overflow;

  // The W burst is the oldest issued one, or else the accepted one whose AW
  // is presented. Once that one has all its beats, W is ahead until its AW.
  logic aw_fire, w_fire;
  acc_t acc_head, iss_head, w_head;
  beat_t w_expect;
  logic  w_open;
  logic  w_have;

  assign aw_fire  = m_host_awvalid_i && m_host_awready_i;
  assign w_fire   = m_host_wvalid_i && m_host_wready_i;
  assign acc_head = acc_q[0];
  assign iss_head = iss_q[0];
  assign w_open   = iss_cnt_q != '0 || (m_host_awvalid_i && acc_cnt_q != '0 && !w_ahead_q);
  assign w_head   = iss_cnt_q != '0 ? iss_head : acc_head;
  assign w_have   = w_open && beat_cnt_q[w_head.client] != '0;
  assign w_expect = beat_q[w_head.client][0];

  always_comb begin
    acc_d = acc_q;
    acc_cnt_d = acc_cnt_q;
    iss_d = iss_q;
    iss_cnt_d = iss_cnt_q;
    beat_d = beat_q;
    beat_cnt_d = beat_cnt_q;
    w_idx_d = w_idx_q;
    w_ahead_d = w_ahead_q;
    overflow = 1'b0;

    // W beat leaves its client's queue, the last one closes the burst
    if (w_fire && w_have) begin
      for (int unsigned i = 0; i < BEAT_DEPTH - 1; i++) begin
        beat_d[w_head.client][i] = beat_q[w_head.client][i+1];
      end
      beat_cnt_d[w_head.client] = beat_cnt_q[w_head.client] - 1'b1;
      w_idx_d = w_idx_q + 1'b1;
      if (w_idx_q == w_head.req.len) begin
        w_idx_d = '0;
        if (iss_cnt_q != '0) begin
          for (int unsigned i = 0; i < REQ_DEPTH - 1; i++) begin
            iss_d[i] = iss_q[i+1];
          end
          iss_cnt_d = iss_cnt_q - 1'b1;
        end else begin
          w_ahead_d = 1'b1;
        end
      end
    end

    // AW moves the oldest accepted request to the issued queue, unless its
    // W burst has already gone
    if (aw_fire && acc_cnt_q != '0) begin
      for (int unsigned i = 0; i < REQ_DEPTH - 1; i++) begin
        acc_d[i] = acc_q[i+1];
      end
      acc_cnt_d = acc_cnt_q - 1'b1;
      if (w_ahead_d) begin
        w_ahead_d = 1'b0;
      end else if (iss_cnt_d < (REQ_W + 1)'(REQ_DEPTH)) begin
        iss_d[iss_cnt_d[REQ_W-1:0]] = acc_head;
        iss_cnt_d = iss_cnt_d + 1'b1;
      end else begin
        overflow = 1'b1;
      end
    end

    // New requests and beats
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (req_fire[c]) begin
        if (acc_cnt_d < (REQ_W + 1)'(REQ_DEPTH)) begin
          acc_d[acc_cnt_d[REQ_W-1:0]] = '{client: 2'(c), req: req_in[c]};
          acc_cnt_d = acc_cnt_d + 1'b1;
        end else begin
          overflow = 1'b1;
        end
      end
      if (beat_fire[c]) begin
        if (beat_cnt_d[c] < (BEAT_W + 1)'(BEAT_DEPTH)) begin
          beat_d[c][beat_cnt_d[c][BEAT_W-1:0]] = '{data: beat_in[c].data, strb: beat_in[c].strb};
          beat_cnt_d[c] = beat_cnt_d[c] + 1'b1;
        end else begin
          overflow = 1'b1;
        end
      end
    end

    if (clr_i) begin
      acc_cnt_d = '0;
      iss_cnt_d = '0;
      beat_cnt_d = '0;
      w_idx_d = '0;
      w_ahead_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_cnt_q <= '0;
      iss_cnt_q <= '0;
      beat_cnt_q <= '0;
      w_idx_q <= '0;
      w_ahead_q <= 1'b0;
    end else begin
      acc_cnt_q <= acc_cnt_d;
      iss_cnt_q <= iss_cnt_d;
      beat_cnt_q <= beat_cnt_d;
      w_idx_q <= w_idx_d;
      w_ahead_q <= w_ahead_d;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q  <= acc_d;
    iss_q  <= iss_d;
    beat_q <= beat_d;
  end

  logic aw_match;
  logic w_match;

  assign aw_match = acc_cnt_q != '0 && m_host_awaddr_i == acc_head.req.addr
      && m_host_awlen_i == 8'(acc_head.req.len);
  assign w_match = w_have && m_host_wdata_i == w_expect.data && m_host_wstrb_i == w_expect.strb
      && m_host_wlast_i == (w_idx_q == w_head.req.len);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!overflow);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      AwInAcceptOrder : assert (!aw_fire || aw_match);
      AwFixedFields :
      assert (!m_host_awvalid_i || (m_host_awid_i == '0 && m_host_awsize_i == 3'd5
          && m_host_awburst_i == 2'b01));
      WWithItsAw : assert (!m_host_wvalid_i || w_open);
      WInAwOrder : assert (!w_fire || w_match);
      CoverDataThenCqe :
      cover (aw_fire && acc_head.client == 2'd1 && iss_cnt_q != '0 && iss_head.client == 2'd0);
      CoverCqeThenIrq :
      cover (aw_fire && acc_head.client == 2'd2 && iss_cnt_q != '0 && iss_head.client == 2'd1);
      CoverWAheadOfAw : cover (w_ahead_q && !aw_fire);
    end
  end
`else
  AwInAcceptOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> aw_match);
  AwFixedFields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_host_awvalid_i |-> m_host_awid_i == '0 && m_host_awsize_i == 3'd5 && m_host_awburst_i == 2'b01);
  WWithItsAw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_host_wvalid_i |-> w_open);
  WInAwOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_match);
  HwrCheckerRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow);

  CoverThreeWriters :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    acc_cnt_q >= 3 && acc_q[0].client != acc_q[1].client && acc_q[1].client != acc_q[2].client);
`endif

endmodule
