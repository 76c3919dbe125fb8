// Host read side: AR arbitration, read-ID pool and R routing
//
// Each accepted request takes a read ID in the cycle it is granted and goes
// out through a two-entry AR buffer. Every ID keeps a two-deep owner FIFO
// (client and context), so tn_dma can queue a second read behind one of its
// own IDs and rely on same-ID order. An R beat passes a two-entry skid
// buffer, looks up the owner at the head of its ID and waits in a routing
// register until that client takes it.
module tn_hif_rd
  import tn_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic run_i,
    output logic busy_o,
    output logic idle_o,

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

    output logic evt_stray_o
);

  `include "tn_assert.svh"

  localparam int unsigned NUM_CLIENTS = 3;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);

  typedef enum logic [1:0] {
    CLIENT_SQF,
    CLIENT_PRP,
    CLIENT_DMA
  } client_e;

  typedef struct packed {
    rid_t   id;
    haddr_t addr;
    blen_t  len;
  } ar_entry_t;

  typedef struct packed {
    rid_t       id;
    data_t      data;
    logic [1:0] resp;
    logic       user;
    logic       last;
  } r_entry_t;

  // ------------------------------------------------------------------
  // Read-ID pool
  // ------------------------------------------------------------------
  logic    [          1:0] id_count_q    [HOST_RIDS];
  logic    [          1:0] id_count_d    [HOST_RIDS];
  client_e                 id_owner_q    [HOST_RIDS];
  client_e                 id_owner_d    [HOST_RIDS];
  logic                    id_head_q     [HOST_RIDS];
  logic                    id_head_d     [HOST_RIDS];
  rctx_t                   id_ctx_q      [HOST_RIDS] [2];

  logic    [HOST_RIDS-1:0] id_free;
  logic    [HOST_RIDS-1:0] id_dma_single;
  logic    [HOST_RIDS-1:0] shared_mask;
  logic    [HOST_RIDS-1:0] dma_free;
  logic                    ctrl_has_id;
  logic                    dma_has_id;
  rid_t                    ctrl_id;
  rid_t                    dma_free_id;
  rid_t                    dma_join_id;
  rid_t                    dma_id;

  // Lowest set bit, picked within groups of 16 and then among groups
  localparam int unsigned PICK_GROUPS = HOST_RIDS / 16;

  function automatic rid_t first_set(logic [HOST_RIDS-1:0] bits);
    logic [3:0] low[PICK_GROUPS];
    logic [PICK_GROUPS-1:0] any;
    rid_t index;
    for (int g = 0; g < int'(PICK_GROUPS); g++) begin
      low[g] = '0;
      any[g] = (bits[g*16+:16] != '0);
      for (int i = 15; i >= 0; i--) begin
        if (bits[g*16+i]) begin
          low[g] = 4'(unsigned'(i));
        end
      end
    end
    index = '0;
    for (int g = int'(PICK_GROUPS) - 1; g >= 0; g--) begin
      if (any[g]) begin
        index = rid_t'(g * 16 + int'(low[g]));
      end
    end
    return index;
  endfunction

  always_comb begin
    for (int i = 0; i < int'(HOST_RIDS); i++) begin
      id_free[i] = (id_count_q[i] == 2'd0);
      id_dma_single[i] = (id_count_q[i] == 2'd1) && (id_owner_q[i] == CLIENT_DMA);
      shared_mask[i] = (i >= int'(CTRL_RIDS));
    end
  end

  // Control reads try the reserved IDs first, which sit lowest
  assign ctrl_has_id = (id_free != '0);
  assign ctrl_id = first_set(id_free);

  // Data reads use a free shared ID, else join one of their own
  assign dma_free = id_free & shared_mask;
  assign dma_free_id = first_set(dma_free);
  assign dma_join_id = first_set(id_dma_single & shared_mask);
  assign dma_has_id = ((dma_free | (id_dma_single & shared_mask)) != '0);
  assign dma_id = (dma_free != '0) ? dma_free_id : dma_join_id;

  // ------------------------------------------------------------------
  // AR arbitration
  // ------------------------------------------------------------------
  logic      [NUM_CLIENTS-1:0] rd_request;
  logic      [NUM_CLIENTS-1:0] rd_grant;
  logic                        ar_in_ready;
  logic                        ar_push;
  ar_entry_t                   ar_in;
  ar_entry_t                   ar_out;
  logic                        ar_out_valid;
  logic      [            1:0] ar_count;
  hrd_req_t                    granted_req;
  client_e                     granted_client;
  rid_t                        granted_id;

  assign rd_request[CLIENT_SQF] = sqf_rd_valid_i && ctrl_has_id;
  assign rd_request[CLIENT_PRP] = prp_rd_valid_i && ctrl_has_id;
  assign rd_request[CLIENT_DMA] = dma_rd_valid_i && dma_has_id;

  tn_hif_rr #(
      .N(NUM_CLIENTS)
  ) u_ar_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clr_i    (clr_i),
      .req_i    (rd_request & {NUM_CLIENTS{ar_in_ready && run_i}}),
      .advance_i(ar_push),
      .grant_o  (rd_grant)
  );

  assign sqf_rd_ready_o = rd_grant[CLIENT_SQF];
  assign prp_rd_ready_o = rd_grant[CLIENT_PRP];
  assign dma_rd_ready_o = rd_grant[CLIENT_DMA];
  assign ar_push = (rd_grant != '0);

  always_comb begin
    granted_req = dma_rd_i;
    granted_client = CLIENT_DMA;
    granted_id = dma_id;
    if (rd_grant[CLIENT_SQF]) begin
      granted_req = sqf_rd_i;
      granted_client = CLIENT_SQF;
      granted_id = ctrl_id;
    end else if (rd_grant[CLIENT_PRP]) begin
      granted_req = prp_rd_i;
      granted_client = CLIENT_PRP;
      granted_id = ctrl_id;
    end
  end

  assign ar_in = '{id: granted_id, addr: granted_req.addr, len: granted_req.len};

  tn_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_out_valid),
      .out_ready_i(m_host_arready_i),
      .out_data_o (ar_out),
      .count_o    (ar_count)
  );

  assign m_host_arvalid_o = ar_out_valid;
  assign m_host_arid_o = ar_out.id;
  assign m_host_araddr_o = ar_out.addr;
  assign m_host_arlen_o = 8'(ar_out.len);
  assign m_host_arsize_o = 3'(BEAT_SHIFT);
  assign m_host_arburst_o = 2'b01;

  // ------------------------------------------------------------------
  // R skid buffer
  // ------------------------------------------------------------------
  logic           r_in_ready;
  r_entry_t       r_in;
  logic           r_valid;
  logic     [1:0] r_count;
  r_entry_t       r_head;
  logic           r_pop;

  assign r_in = '{
          id: m_host_rid_i,
          data: m_host_rdata_i,
          resp: m_host_rresp_i,
          user: m_host_ruser_i,
          last: m_host_rlast_i
      };

  tn_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(2)
  ) u_r_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (m_host_rvalid_i && run_i),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_valid),
      .out_ready_i(r_pop),
      .out_data_o (r_head),
      .count_o    (r_count)
  );

  assign m_host_rready_o = r_in_ready && run_i;

  // ------------------------------------------------------------------
  // Owner lookup into the routing register
  // ------------------------------------------------------------------
  logic            route_valid_q;
  logic            route_stray_q;
  client_e         route_owner_q;
  rid_t            route_id_q;
  hrd_beat_t       route_beat_q;
  logic            route_ready;
  logic            route_take;
  logic            route_done;
  logic            route_client_ready;
  logic            popping_same_id;
  logic      [1:0] lookup_count;
  logic            lookup_head;
  hresp_e          lookup_resp;

  // The routing register may be handing over the last beat of this same ID
  // in this cycle, and the ID state only moves at the edge, so the lookup
  // steps past that read itself.
  assign popping_same_id = route_done && (route_id_q == r_head.id);
  assign lookup_count = id_count_q[r_head.id] - 2'(popping_same_id);
  assign lookup_head = id_head_q[r_head.id] ^ popping_same_id;

  always_comb begin
    if (r_head.resp == AXI_RESP_DECERR) begin
      lookup_resp = HRESP_UR;
    end else if (r_head.resp == AXI_RESP_SLVERR) begin
      lookup_resp = HRESP_CA;
    end else if (r_head.user) begin
      lookup_resp = HRESP_POISON;
    end else begin
      lookup_resp = HRESP_OK;
    end
  end

  always_comb begin
    case (route_owner_q)
      CLIENT_SQF: route_client_ready = sqf_rdb_ready_i;
      CLIENT_PRP: route_client_ready = prp_rdb_ready_i;
      CLIENT_DMA: route_client_ready = dma_rdb_ready_i;
      default: route_client_ready = 1'b0;
    endcase
  end

  // A beat whose ID has nothing outstanding is taken and dropped
  assign route_take = route_valid_q && (route_stray_q || route_client_ready);
  assign route_done = route_take && !route_stray_q && route_beat_q.last;
  assign route_ready = !route_valid_q || route_take;
  assign r_pop = r_valid && route_ready;
  assign evt_stray_o = route_valid_q && route_stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_valid_q <= 1'b0;
      route_stray_q <= 1'b0;
      route_owner_q <= CLIENT_SQF;
      route_id_q <= '0;
    end else if (clr_i) begin
      route_valid_q <= 1'b0;
    end else if (route_ready) begin
      route_valid_q <= r_valid;
      route_stray_q <= (lookup_count == 2'd0);
      route_owner_q <= id_owner_q[r_head.id];
      route_id_q <= r_head.id;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_pop) begin
      route_beat_q.data <= r_head.data;
      route_beat_q.ctx  <= id_ctx_q[r_head.id][lookup_head];
      route_beat_q.last <= r_head.last;
      route_beat_q.resp <= lookup_resp;
    end
  end

  assign sqf_rdb_valid_o = route_valid_q && !route_stray_q && (route_owner_q == CLIENT_SQF);
  assign prp_rdb_valid_o = route_valid_q && !route_stray_q && (route_owner_q == CLIENT_PRP);
  assign dma_rdb_valid_o = route_valid_q && !route_stray_q && (route_owner_q == CLIENT_DMA);
  assign sqf_rdb_o = route_beat_q;
  assign prp_rdb_o = route_beat_q;
  assign dma_rdb_o = route_beat_q;

  // ------------------------------------------------------------------
  // ID state update
  // ------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < int'(HOST_RIDS); i++) begin
      id_count_d[i] = id_count_q[i];
      id_owner_d[i] = id_owner_q[i];
      id_head_d[i]  = id_head_q[i];

      if (route_done && (route_id_q == rid_t'(i))) begin
        id_count_d[i] = id_count_d[i] - 2'd1;
        id_head_d[i]  = !id_head_q[i];
      end
      if (ar_push && (granted_id == rid_t'(i))) begin
        id_count_d[i] = id_count_d[i] + 2'd1;
        id_owner_d[i] = granted_client;
      end

      if (clr_i) begin
        id_count_d[i] = '0;
        id_head_d[i]  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(HOST_RIDS); i++) begin
        id_count_q[i] <= '0;
        id_owner_q[i] <= CLIENT_SQF;
        id_head_q[i]  <= 1'b0;
      end
    end else begin
      for (int i = 0; i < int'(HOST_RIDS); i++) begin
        id_count_q[i] <= id_count_d[i];
        id_owner_q[i] <= id_owner_d[i];
        id_head_q[i]  <= id_head_d[i];
      end
    end
  end

  // The new read goes behind the one in flight, if any
  always_ff @(posedge clk_i) begin
    if (ar_push) begin
      id_ctx_q[granted_id][id_head_q[granted_id]^id_count_q[granted_id][0]] <= granted_req.ctx;
    end
  end

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  logic any_outstanding;

  always_comb begin
    any_outstanding = 1'b0;
    for (int i = 0; i < int'(HOST_RIDS); i++) begin
      any_outstanding = any_outstanding || (id_count_q[i] != 2'd0);
    end
  end

  assign busy_o = (ar_count != '0) || (r_count != '0) || route_valid_q;
  assign idle_o = !any_outstanding && !busy_o;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(ArStable, m_host_arvalid_o, m_host_arready_i, {
                       m_host_arid_o, m_host_araddr_o, m_host_arlen_o}, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(SqfBeatStable, sqf_rdb_valid_o, sqf_rdb_ready_i, sqf_rdb_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(PrpBeatStable, prp_rdb_valid_o, prp_rdb_ready_i, prp_rdb_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DmaBeatStable, dma_rdb_valid_o, dma_rdb_ready_i, dma_rdb_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_ONEHOT0(OneBeatOwner, {sqf_rdb_valid_o, prp_rdb_valid_o, dma_rdb_valid_o}, clk_i,
                     rst_ni)

  // No read across 4 KiB. The 4-bit length already caps it at 512 bytes.
  `TN_ASSERT_IMPL(
      ArWithinPage, m_host_arvalid_o,
      ({1'b0, m_host_araddr_o[PAGE_SHIFT-1:BEAT_SHIFT]} + m_host_arlen_o) < 8'(PAGE_BYTES / STRB_W),
      clk_i, rst_ni)

  // ID pool
  `TN_ASSERT_IMPL(
      AllocFreeOrJoin, ar_push,
      (id_count_q[granted_id] == 2'd0) || ((granted_client == CLIENT_DMA) && (id_count_q[granted_id] == 2'd1) && (id_owner_q[granted_id] == CLIENT_DMA)),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(DmaShared, ar_push && (granted_client == CLIENT_DMA),
                  granted_id >= rid_t'(CTRL_RIDS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoOwnerFifoOverflow, ar_push, id_count_q[granted_id] != 2'd2, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ArBufferRoom, ar_push, ar_in_ready, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReadyOnlyInRun, m_host_rready_o, run_i, clk_i, rst_ni)

  `TN_COVER(DmaJoinsBusyId,
            ar_push && (granted_client == CLIENT_DMA) && (id_count_q[granted_id] == 2'd1), clk_i,
            rst_ni)
  `TN_COVER(CtrlUsesSharedId,
            ar_push && (granted_client != CLIENT_DMA) && (granted_id >= rid_t'(CTRL_RIDS)), clk_i,
            rst_ni)
  `TN_COVER(StrayBeat, evt_stray_o, clk_i, rst_ni)

endmodule
