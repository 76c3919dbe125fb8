// Host read side: AR arbitration, read-ID pool and R routing
//
// Each accepted request takes a read ID in the cycle it is granted and goes
// out through a two-entry AR buffer. Every ID keeps a two-deep owner FIFO
// (client and context), so tn_dma can queue a second read behind one of its
// own IDs and rely on same-ID order. An R beat is registered, looks up the
// owner at the head of its ID and goes into that client's own buffer, which
// has credits for every beat granted, so R never waits for a client.
module tn_hif_rd
  import tn_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic ret_i,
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

  localparam int unsigned MAX_READ_BEATS = HOST_RD_MAX_BYTES / STRB_W;
  localparam int unsigned BUF_BEATS[NUM_CLIENTS] = '{
      FETCH_ENTRIES * MAX_READ_BEATS,
      PRP_CTXS * MAX_READ_BEATS,
      HOST_RIDS * MAX_READ_BEATS
  };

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
  logic    [          1:0] id_issued_q   [HOST_RIDS];
  logic    [          1:0] id_issued_d   [HOST_RIDS];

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
  logic                        ar_fire;
  hrd_req_t                    granted_req;
  client_e                     granted_client;
  rid_t                        granted_id;

  logic      [NUM_CLIENTS-1:0] buf_fits;
  blen_t                       client_len     [NUM_CLIENTS];

  assign client_len[CLIENT_SQF] = sqf_rd_i.len;
  assign client_len[CLIENT_PRP] = prp_rd_i.len;
  assign client_len[CLIENT_DMA] = dma_rd_i.len;

  // A read goes out only with an ID and room for all of its beats
  assign rd_request[CLIENT_SQF] = sqf_rd_valid_i && ctrl_has_id && buf_fits[CLIENT_SQF];
  assign rd_request[CLIENT_PRP] = prp_rd_valid_i && ctrl_has_id && buf_fits[CLIENT_PRP];
  assign rd_request[CLIENT_DMA] = dma_rd_valid_i && dma_has_id && buf_fits[CLIENT_DMA];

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
  assign ar_fire = ar_out_valid && m_host_arready_i;

  // ------------------------------------------------------------------
  // R input register and owner lookup
  // ------------------------------------------------------------------
  logic            in_valid_q;
  logic            in_with_ar_q;
  rid_t            in_id_q;
  data_t           in_data_q;
  logic      [1:0] in_resp_q;
  logic            in_user_q;
  logic            in_last_q;
  logic            in_stray;
  client_e         in_owner;
  logic            in_done;
  hrd_beat_t       in_beat;
  hresp_e          in_hresp;

  // Every beat finds room in its client's buffer, so R is only held in reset
  assign m_host_rready_o = run_i;

  // The clear leaves a beat taken in its cycle alone. Nothing is outstanding
  // then, so the beat is a stray and must still be reported.
  // A beat taken at the edge that also takes the AR of its ID cannot belong
  // to that read, so we note it for the stray check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      in_with_ar_q <= 1'b0;
    end else begin
      in_valid_q   <= m_host_rvalid_i && run_i;
      in_with_ar_q <= ar_fire && (m_host_arid_o == m_host_rid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_host_rvalid_i) begin
      in_id_q   <= m_host_rid_i;
      in_data_q <= m_host_rdata_i;
      in_resp_q <= m_host_rresp_i;
      in_user_q <= m_host_ruser_i;
      in_last_q <= m_host_rlast_i;
    end
  end

  always_comb begin
    if (in_resp_q == AXI_RESP_DECERR) begin
      in_hresp = HRESP_UR;
    end else if (in_resp_q == AXI_RESP_SLVERR) begin
      in_hresp = HRESP_CA;
    end else if (in_user_q) begin
      in_hresp = HRESP_POISON;
    end else begin
      in_hresp = HRESP_OK;
    end
  end

  // The last beat pops the owner FIFO as it is routed, so the next beat of
  // the ID, one cycle behind, already sees the next read.
  // The owner FIFO counts a read from its grant, but the host may answer it
  // only after its AR handshake, so the stray check counts from there.
  assign in_stray = (id_issued_q[in_id_q] == {1'b0, in_with_ar_q});
  assign in_owner = id_owner_q[in_id_q];
  assign in_done = in_valid_q && !in_stray && in_last_q;
  assign in_beat = '{
          data: in_data_q,
          ctx: id_ctx_q[in_id_q][id_head_q[in_id_q]],
          last: in_last_q,
          resp: in_hresp
      };

  // A beat whose ID has nothing outstanding is dropped.
  // In retention our clock is stopped while R stays ready, so the input
  // register never sees a beat taken then. Nothing is outstanding in that
  // state, so we report such a beat straight from the port.
  assign evt_stray_o = (in_valid_q && in_stray) || (m_host_rvalid_i && m_host_rready_o && ret_i);

  // ------------------------------------------------------------------
  // Client buffers
  // ------------------------------------------------------------------
  // BUF_BEATS gives tn_sqf and tn_dma room for all they can have in flight
  // (16 fetches, 64 reads), so their credits never bind before their own limits.
  logic      [NUM_CLIENTS-1:0] buf_busy;
  logic      [NUM_CLIENTS-1:0] client_rdb_valid;
  logic      [NUM_CLIENTS-1:0] client_rdb_ready;
  hrd_beat_t                   client_rdb       [NUM_CLIENTS];

  assign client_rdb_ready[CLIENT_SQF] = sqf_rdb_ready_i;
  assign client_rdb_ready[CLIENT_PRP] = prp_rdb_ready_i;
  assign client_rdb_ready[CLIENT_DMA] = dma_rdb_ready_i;

  for (genvar c = 0; c < int'(NUM_CLIENTS); c++) begin : g_buf
    tn_hif_rbuf #(
        .DEPTH(BUF_BEATS[c])
    ) u_rbuf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .ret_i      (ret_i),
        .len_i      (client_len[c]),
        .fits_o     (buf_fits[c]),
        .grant_i    (rd_grant[c]),
        .in_valid_i (in_valid_q && !in_stray && (in_owner == client_e'(c))),
        .in_beat_i  (in_beat),
        .out_valid_o(client_rdb_valid[c]),
        .out_ready_i(client_rdb_ready[c]),
        .out_beat_o (client_rdb[c]),
        .busy_o     (buf_busy[c])
    );
  end

  assign sqf_rdb_valid_o = client_rdb_valid[CLIENT_SQF];
  assign prp_rdb_valid_o = client_rdb_valid[CLIENT_PRP];
  assign dma_rdb_valid_o = client_rdb_valid[CLIENT_DMA];
  assign sqf_rdb_o = client_rdb[CLIENT_SQF];
  assign prp_rdb_o = client_rdb[CLIENT_PRP];
  assign dma_rdb_o = client_rdb[CLIENT_DMA];

  // ------------------------------------------------------------------
  // ID state update
  // ------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < int'(HOST_RIDS); i++) begin
      id_count_d[i] = id_count_q[i];
      id_owner_d[i] = id_owner_q[i];
      id_head_d[i]  = id_head_q[i];

      if (in_done && (in_id_q == rid_t'(i))) begin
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

  // Reads per ID whose AR the host has taken
  always_comb begin
    for (int i = 0; i < int'(HOST_RIDS); i++) begin
      id_issued_d[i] = id_issued_q[i];
      if (in_done && (in_id_q == rid_t'(i))) begin
        id_issued_d[i] = id_issued_d[i] - 2'd1;
      end
      if (ar_fire && (ar_out.id == rid_t'(i))) begin
        id_issued_d[i] = id_issued_d[i] + 2'd1;
      end
      if (clr_i) begin
        id_issued_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(HOST_RIDS); i++) begin
        id_count_q[i]  <= '0;
        id_owner_q[i]  <= CLIENT_SQF;
        id_head_q[i]   <= 1'b0;
        id_issued_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < int'(HOST_RIDS); i++) begin
        id_count_q[i]  <= id_count_d[i];
        id_owner_q[i]  <= id_owner_d[i];
        id_head_q[i]   <= id_head_d[i];
        id_issued_q[i] <= id_issued_d[i];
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

  // A beat in the input register with nothing outstanding is a stray, which
  // belongs to no read, so it keeps the unit busy but not out of idle.
  assign busy_o = (ar_count != '0) || in_valid_q || (buf_busy != '0);
  assign idle_o = !any_outstanding && (ar_count == '0) && (buf_busy == '0);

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
  `TN_ASSERT_IMPL(IssuedWithinGranted, ar_fire,
                  id_issued_q[m_host_arid_o] < id_count_q[m_host_arid_o], clk_i, rst_ni)
  `TN_ASSERT_IMPL(ArBufferRoom, ar_push, ar_in_ready, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReadyOnlyInRun, m_host_rready_o, run_i, clk_i, rst_ni)

  `TN_COVER(DmaJoinsBusyId,
            ar_push && (granted_client == CLIENT_DMA) && (id_count_q[granted_id] == 2'd1), clk_i,
            rst_ni)
  `TN_COVER(CtrlUsesSharedId,
            ar_push && (granted_client != CLIENT_DMA) && (granted_id >= rid_t'(CTRL_RIDS)), clk_i,
            rst_ni)
  `TN_COVER(StrayBeat, evt_stray_o, clk_i, rst_ni)
  // tn_prp can have more beats in flight than its buffer holds
  `TN_COVER(RequestWaitsForCredits, prp_rd_valid_i && ctrl_has_id && !buf_fits[CLIENT_PRP], clk_i,
            rst_ni)

endmodule
