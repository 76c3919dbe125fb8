// Host write side: per-burst arbitration, AW and W ordering, B counting
//
// Accepted requests enter a small ring in acceptance order. AW is issued
// from the ring's AW pointer and W beats are taken from the client at the
// W pointer as soon as that burst's AW is presented, without waiting for
// AWREADY, so a host that holds AWREADY until it sees WVALID still makes
// progress. W never runs more than one burst ahead of AW. Every write uses
// ID 0, and B responses only count down the writes outstanding.
module tn_hif_wr
  import tn_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic run_i,
    output logic busy_o,
    output logic idle_o,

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

    output logic evt_host_wr_err_o,
    output logic evt_stray_o
);

  `include "tn_assert.svh"

  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned WR_OUT_W = 10;
  localparam logic [WR_OUT_W-1:0] WR_OUT_BELOW_FULL = {{(WR_OUT_W - 1) {1'b1}}, 1'b0};
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam int unsigned MSG_WAIT_MAX = 2;

  typedef enum logic [1:0] {
    CLIENT_DMA,
    CLIENT_CQ,
    CLIENT_IRQ
  } client_e;
  typedef logic [RING_W:0] ring_ptr_t;

  // ------------------------------------------------------------------
  // Request ring
  // ------------------------------------------------------------------
  client_e ring_client_q[RING_DEPTH];
  haddr_t ring_addr_q[RING_DEPTH];
  blen_t ring_len_q[RING_DEPTH];
  ring_ptr_t accept_ptr_q, accept_ptr_d;
  ring_ptr_t aw_ptr_q, aw_ptr_d;
  ring_ptr_t w_ptr_q, w_ptr_d;
  logic ring_full_q, ring_full_d;
  logic w_ahead_q, w_ahead_d;
  logic w_open_q, w_open_d;
  logic aw_pending;

  assign aw_pending = (aw_ptr_q != accept_ptr_q);

  // ------------------------------------------------------------------
  // Per-burst arbitration
  // ------------------------------------------------------------------
  logic     [NUM_CLIENTS-1:0] wr_request;
  logic     [NUM_CLIENTS-1:0] wr_grant;
  logic                       accept;
  client_e                    accepted_client;
  hwr_req_t                   accepted;

  // Hold back tn_irq while two messages wait for their AW handshake, which
  // is the MSI-X late-message limit. W beats are taken before AW, so
  // tn_irq's own beat buffer does not bound it.
  logic [1:0] msg_wait_q, msg_wait_d;
  logic msg_full;

  assign msg_full   = (msg_wait_q == 2'(MSG_WAIT_MAX));
  assign wr_request = {irq_wr_valid_i && !msg_full, cq_wr_valid_i, dma_wr_valid_i};

  tn_hif_rr #(
      .N(NUM_CLIENTS)
  ) u_aw_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clr_i    (clr_i),
      .req_i    (wr_request & {NUM_CLIENTS{!ring_full_q && run_i}}),
      .advance_i(accept),
      .grant_o  (wr_grant)
  );

  assign dma_wr_ready_o = wr_grant[CLIENT_DMA];
  assign cq_wr_ready_o = wr_grant[CLIENT_CQ];
  assign irq_wr_ready_o = wr_grant[CLIENT_IRQ];
  assign accept = (wr_grant != '0);

  always_comb begin
    accepted_client = CLIENT_DMA;
    accepted = dma_wr_i;
    if (wr_grant[CLIENT_CQ]) begin
      accepted_client = CLIENT_CQ;
      accepted = cq_wr_i;
    end else if (wr_grant[CLIENT_IRQ]) begin
      accepted_client = CLIENT_IRQ;
      accepted = irq_wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ring_client_q[accept_ptr_q[RING_W-1:0]] <= accepted_client;
      ring_addr_q[accept_ptr_q[RING_W-1:0]] <= accepted.addr;
      ring_len_q[accept_ptr_q[RING_W-1:0]] <= accepted.len;
    end
  end

  // ------------------------------------------------------------------
  // AW
  // ------------------------------------------------------------------
  logic [WR_OUT_W-1:0] wr_out_q, wr_out_d;
  logic wr_out_full;
  logic aw_fire;
  logic b_fire;
  logic b_stray;

  // Hold AW back when the outstanding-write count would wrap
  assign wr_out_full = (wr_out_q == '1);
  assign m_host_awvalid_o = aw_pending && !wr_out_full;
  assign m_host_awid_o = '0;
  assign m_host_awaddr_o = ring_addr_q[aw_ptr_q[RING_W-1:0]];
  assign m_host_awlen_o = 8'(ring_len_q[aw_ptr_q[RING_W-1:0]]);
  assign m_host_awsize_o = 3'(BEAT_SHIFT);
  assign m_host_awburst_o = 2'b01;
  assign aw_fire = m_host_awvalid_o && m_host_awready_i;

  // ------------------------------------------------------------------
  // W
  // ------------------------------------------------------------------
  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_entry_t;

  client_e w_client;
  blen_t   w_len;
  blen_t beat_q, beat_d;
  logic            w_in_ready;
  logic            w_out_valid;
  logic      [1:0] w_count;
  w_entry_t        w_in;
  w_entry_t        w_out;
  hwr_beat_t       client_beat;
  logic            client_beat_valid;
  logic            beat_take;
  logic            beat_last;

  assign w_client = ring_client_q[w_ptr_q[RING_W-1:0]];
  assign w_len = ring_len_q[w_ptr_q[RING_W-1:0]];
  assign beat_last = (beat_q == w_len);

  always_comb begin
    case (w_client)
      CLIENT_CQ: begin
        client_beat = cq_wrb_i;
        client_beat_valid = cq_wrb_valid_i;
      end
      CLIENT_IRQ: begin
        client_beat = irq_wrb_i;
        client_beat_valid = irq_wrb_valid_i;
      end
      CLIENT_DMA: begin
        client_beat = dma_wrb_i;
        client_beat_valid = dma_wrb_valid_i;
      end
      default: begin
        client_beat = '0;
        client_beat_valid = 1'b0;
      end
    endcase
  end

  assign beat_take = w_open_q && client_beat_valid && w_in_ready && run_i;
  assign dma_wrb_ready_o = w_open_q && (w_client == CLIENT_DMA) && w_in_ready && run_i;
  assign cq_wrb_ready_o = w_open_q && (w_client == CLIENT_CQ) && w_in_ready && run_i;
  assign irq_wrb_ready_o = w_open_q && (w_client == CLIENT_IRQ) && w_in_ready && run_i;

  assign w_in = '{data: client_beat.data, strb: client_beat.strb, last: beat_last};

  tn_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (beat_take),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_out_valid),
      .out_ready_i(m_host_wready_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign m_host_wvalid_o = w_out_valid;
  assign m_host_wdata_o = w_out.data;
  assign m_host_wstrb_o = w_out.strb;
  assign m_host_wlast_o = w_out.last;

  // ------------------------------------------------------------------
  // B
  // ------------------------------------------------------------------
  // bready follows the run flag so nothing is taken while in reset
  assign m_host_bready_o = run_i;
  assign b_fire = m_host_bvalid_i && run_i;
  assign b_stray = (m_host_bid_i != '0) || (wr_out_q == '0);
  assign evt_stray_o = b_fire && b_stray;
  assign evt_host_wr_err_o = b_fire && !b_stray && (m_host_bresp_i != AXI_RESP_OKAY);

  // ------------------------------------------------------------------
  // Pointers and counters
  // ------------------------------------------------------------------
  logic wr_out_inc;
  logic wr_out_dec;
  logic wr_out_full_d;

  assign wr_out_inc = aw_fire && !(b_fire && !b_stray);
  assign wr_out_dec = !aw_fire && b_fire && !b_stray;

  always_comb begin
    accept_ptr_d = accept_ptr_q;
    aw_ptr_d = aw_ptr_q;
    w_ptr_d = w_ptr_q;
    beat_d = beat_q;
    wr_out_d = wr_out_q;
    wr_out_full_d = wr_out_full;

    if (accept) begin
      accept_ptr_d = accept_ptr_q + 1'b1;
    end
    if (aw_fire) begin
      aw_ptr_d = aw_ptr_q + 1'b1;
    end
    if (beat_take) begin
      beat_d = beat_q + 1'b1;
      if (beat_last) begin
        beat_d  = '0;
        w_ptr_d = w_ptr_q + 1'b1;
      end
    end

    if (wr_out_inc) begin
      wr_out_d = wr_out_q + 1'b1;
      wr_out_full_d = (wr_out_q == WR_OUT_BELOW_FULL);
    end else if (wr_out_dec) begin
      wr_out_d = wr_out_q - 1'b1;
      wr_out_full_d = 1'b0;
    end

    msg_wait_d = msg_wait_q;
    case ({
      wr_grant[CLIENT_IRQ], aw_fire && (ring_client_q[aw_ptr_q[RING_W-1:0]] == CLIENT_IRQ)
    })
      2'b10:   msg_wait_d = msg_wait_q + 1'b1;
      2'b01:   msg_wait_d = msg_wait_q - 1'b1;
      default: msg_wait_d = msg_wait_q;
    endcase

    if (clr_i) begin
      msg_wait_d = '0;
      accept_ptr_d = '0;
      aw_ptr_d = '0;
      w_ptr_d = '0;
      beat_d = '0;
      wr_out_d = '0;
      wr_out_full_d = 1'b0;
    end
  end

  // Registered W and ring decisions
  //
  // The W pointer may run one burst past the AW pointer when a whole burst
  // is taken while its AW is still waiting for AWREADY. Its ring slot is
  // then held by the AW pointer, so the ring frees slots from the older of
  // the two.
  //
  // Each flag is worked out from registers for all eight mixes of the accept,
  // AW and W-advance events, and the events only select one at the end. This
  // keeps AWREADY and the client valids to a short mux.
  localparam int unsigned EVENT_MIXES = 8;

  logic w_advance;
  logic [EVENT_MIXES-1:0] w_ahead_next;
  logic [EVENT_MIXES-1:0] w_apart_next;
  logic [EVENT_MIXES-1:0] aw_pending_next;
  logic [EVENT_MIXES-1:0] ring_full_next;
  logic [2:0] event_mix;

  assign w_advance = beat_take && beat_last;
  assign event_mix = {accept, aw_fire, w_advance};

  always_comb begin
    for (int unsigned mix = 0; mix < EVENT_MIXES; mix++) begin
      ring_ptr_t accept_next;
      ring_ptr_t aw_next;
      ring_ptr_t w_next;
      ring_ptr_t release_next;

      accept_next = accept_ptr_q + ring_ptr_t'(mix[2]);
      aw_next = aw_ptr_q + ring_ptr_t'(mix[1]);
      w_next = w_ptr_q + ring_ptr_t'(mix[0]);
      w_ahead_next[mix] = ((w_next - aw_next) == ring_ptr_t'(1));
      w_apart_next[mix] = (w_next != aw_next);
      aw_pending_next[mix] = (aw_next != accept_next);
      release_next = w_ahead_next[mix] ? aw_next : w_next;
      ring_full_next[mix] = ((accept_next - release_next) == ring_ptr_t'(RING_DEPTH));
    end

    w_ahead_d = w_ahead_next[event_mix];
    w_open_d = !w_ahead_next[event_mix]
        && (w_apart_next[event_mix] || (aw_pending_next[event_mix] && !wr_out_full_d));
    ring_full_d = ring_full_next[event_mix];

    if (clr_i) begin
      w_ahead_d = 1'b0;
      w_open_d = 1'b0;
      ring_full_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_ptr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      beat_q <= '0;
      wr_out_q <= '0;
      w_ahead_q <= 1'b0;
      w_open_q <= 1'b0;
      ring_full_q <= 1'b0;
      msg_wait_q <= '0;
    end else begin
      accept_ptr_q <= accept_ptr_d;
      aw_ptr_q <= aw_ptr_d;
      w_ptr_q <= w_ptr_d;
      beat_q <= beat_d;
      wr_out_q <= wr_out_d;
      w_ahead_q <= w_ahead_d;
      w_open_q <= w_open_d;
      ring_full_q <= ring_full_d;
      msg_wait_q <= msg_wait_d;
    end
  end

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = aw_pending || (w_count != '0);
  assign idle_o = (accept_ptr_q == w_ptr_q) && !aw_pending && (w_count == '0) && (wr_out_q == '0);

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(AwStable, m_host_awvalid_o, m_host_awready_i, {
                       m_host_awid_o, m_host_awaddr_o, m_host_awlen_o}, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(WStable, m_host_wvalid_o, m_host_wready_i, {m_host_wdata_o, m_host_wstrb_o,
                                                                   m_host_wlast_o}, clk_i, rst_ni)

  // No write past 256 bytes or across 4 KiB
  `TN_ASSERT_IMPL(AwWithinLimit, m_host_awvalid_o, m_host_awlen_o < 8'(HOST_WR_MAX_BYTES / STRB_W),
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(
      AwWithinPage, m_host_awvalid_o,
      ({1'b0, m_host_awaddr_o[PAGE_SHIFT-1:BEAT_SHIFT]} + m_host_awlen_o) < 8'(PAGE_BYTES / STRB_W),
      clk_i, rst_ni)

  // The client's last flag must agree with the length it asked for
  `TN_ASSERT_IMPL(BeatCountMatchesLen, beat_take, client_beat.last == beat_last, clk_i, rst_ni)

  // Accept, AW and W pointers stay in order, W at most one burst past AW
  `TN_ASSERT(AwBehindAccept, (accept_ptr_q - aw_ptr_q) <= ring_ptr_t'(RING_DEPTH), clk_i, rst_ni)
  `TN_ASSERT(WBehindAw, w_ahead_q || (aw_ptr_q - w_ptr_q) <= ring_ptr_t'(RING_DEPTH), clk_i, rst_ni)
  `TN_ASSERT(WBehindAccept, (accept_ptr_q - w_ptr_q) <= ring_ptr_t'(RING_DEPTH), clk_i, rst_ni)
  `TN_ASSERT_IMPL(WAheadOnlyWhilePresented, w_ahead_q, m_host_awvalid_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoRingOverflow, accept, !ring_full_q, clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoBeatBeforeAw, beat_take,
                  !w_ahead_q && ((w_ptr_q != aw_ptr_q) || m_host_awvalid_o), clk_i, rst_ni)

  // Registered decisions agree with the pointers
  `TN_ASSERT(WAheadMatches, w_ahead_q == ((w_ptr_q - aw_ptr_q) == ring_ptr_t'(1)), clk_i, rst_ni)
  `TN_ASSERT(WOpenMatches, w_open_q == (!w_ahead_q && ((w_ptr_q != aw_ptr_q) || m_host_awvalid_o)),
             clk_i, rst_ni)
  `TN_ASSERT(
      RingFullMatches,
      ring_full_q == ((accept_ptr_q - (w_ahead_q ? aw_ptr_q : w_ptr_q)) == ring_ptr_t'(RING_DEPTH)),
      clk_i, rst_ni)
  `TN_ASSERT(WrOutFullNext, wr_out_full_d == (wr_out_d == '1), clk_i, rst_ni)

  // Messages waiting for AW are the IRQ entries from the AW pointer on
  logic [2:0] msg_in_ring;
  always_comb begin
    msg_in_ring = '0;
    for (int unsigned k = 0; k < RING_DEPTH; k++) begin
      if (ring_ptr_t'(k) < (accept_ptr_q - aw_ptr_q)
          && ring_client_q[aw_ptr_q[RING_W-1:0]+RING_W'(k)] == CLIENT_IRQ) begin
        msg_in_ring = msg_in_ring + 1'b1;
      end
    end
  end
  `TN_ASSERT(MsgWaitMatchesRing, 3'(msg_wait_q) == msg_in_ring, clk_i, rst_ni)
  `TN_ASSERT(MsgWaitInRange, msg_wait_q <= 2'(MSG_WAIT_MAX), clk_i, rst_ni)

  `TN_COVER(ErrorResponse, evt_host_wr_err_o, clk_i, rst_ni)
  `TN_COVER(StrayResponse, evt_stray_o, clk_i, rst_ni)
  `TN_COVER(RingFull, ring_full_q, clk_i, rst_ni)
  `TN_COVER(WAhead, w_ahead_q, clk_i, rst_ni)

endmodule
