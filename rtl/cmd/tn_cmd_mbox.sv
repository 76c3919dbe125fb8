// Firmware registers of tn_cmd: namespace table and admin mailbox
//
// Admin commands other than queue creation wait here by tag until firmware
// pops them. Firmware reads the SQE through a window onto the context RAM,
// queues transfer requests that dispatch runs like one-chunk commands, and
// queues a completion that is held until every transfer of its tag is done.
// We only take transfer, completion and hold requests for a tag firmware owns
// (popped and not yet completed), so a stale context is never used after a reset.
module tn_cmd_mbox
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clr_i,
    input  logic                    flr_clr_i,
    // Register bus
    input  logic                    rb_valid_i,
    output logic                    rb_ready_o,
    // Strobes other than 1111b count as 1111b
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_req_t                 rb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    rb_rsp_valid_o,
    output rb_rsp_t                 rb_rsp_o,
    output ns_ent_t    [NUM_NS-1:0] ns_o,
    // Admin commands from decode
    input  logic                    mb_valid_i,
    output logic                    mb_ready_o,
    input  tag_t                    mb_tag_i,
    output logic                    evt_admin_cmd_o,
    // SQE window
    output logic                    sqe_rd_req_o,
    output tag_t                    sqe_rd_tag_o,
    input  logic                    sqe_rd_gnt_i,
    input  sqe_t                    ctx_rdata_i,
    // Transfers
    output logic                    xr_valid_o,
    input  logic                    xr_ready_i,
    output xfer_req_t               xr_o,
    input  logic                    xd_a_valid_i,
    output logic                    xd_a_ready_o,
    input  xfer_done_t              xd_a_i,
    input  logic                    xd_b_valid_i,
    output logic                    xd_b_ready_o,
    input  xfer_done_t              xd_b_i,
    output logic                    evt_xfer_done_o,
    output logic                    evt_refused_o,
    // Firmware completions
    output logic                    cpl_valid_o,
    input  logic                    cpl_ready_i,
    output cpl_src_t                cpl_o,
    output logic       [   TAG_W:0] held_count_o,
    output logic                    busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned XCNT_W = $clog2(XFER_MAX + 1);
  localparam int unsigned MBQ_W = $clog2(ADMIN_TAGS + 1);

  localparam logic [15:0] A_MB_POP = 16'h0800;
  localparam logic [15:0] A_MB_SEL = 16'h0804;
  localparam logic [15:0] A_MB_HOLD = 16'h0808;
  localparam logic [15:0] A_MB_STATUS = 16'h080c;
  localparam logic [15:0] A_XFER_ADDR_LO = 16'h0810;
  localparam logic [15:0] A_XFER_ADDR_HI = 16'h0814;
  localparam logic [15:0] A_XFER_OFFSET = 16'h0818;
  localparam logic [15:0] A_XFER_CTRL = 16'h081c;
  localparam logic [15:0] A_XFER_DONE = 16'h0820;
  localparam logic [15:0] A_CPL_DW0 = 16'h0824;
  localparam logic [15:0] A_CPL_CTRL = 16'h0828;
  localparam logic [15:0] A_XFER_TOTAL = 16'h082c;
  localparam logic [15:0] A_MB_REFUSE = 16'h0830;

  typedef struct packed {
    tag_t        tag;
    status_t     status;
    logic [31:0] dw0;
  } fw_cpl_t;

  typedef struct packed {
    tag_t tag;
    logic error;
  } done_ent_t;

  typedef enum logic [1:0] {
    REFUSE_NONE = 2'd0,
    REFUSE_XFER = 2'd1,
    REFUSE_CPL  = 2'd2,
    REFUSE_HOLD = 2'd3
  } refuse_req_e;

  typedef struct packed {
    logic        valid;
    logic        more;
    refuse_req_e req;
    tag_t        tag;
  } refuse_t;

  ns_ent_t ns_q[NUM_NS];

  logic access;
  logic [15:0] addr;
  logic [31:0] wdata;
  logic write;
  logic in_ns;
  logic in_sqe;
  logic [NS_W-1:0] ns_index;

  logic busy_q;
  logic rsp_valid_q;
  rb_rsp_t rsp_q;
  logic sqe_req_q, sqe_data_q;
  logic [3:0] sqe_word_q;
  logic [31:0] rdata;
  logic err;
  logic immediate;
  logic window_open;

  tag_t sel_q;
  logic [BADDR_W-1:0] xfer_addr_q;
  xlen_t xfer_offset_q;
  xlen_t xfer_total_q;
  logic [31:0] dw0_q;
  logic [ADMIN_TAGS-1:0] held_q;
  logic [ADMIN_TAGS-1:0] owned_q;
  logic tag_owned;
  refuse_req_e refuse_req;
  refuse_t refuse_q;
  logic evt_refused_q;
  logic [XCNT_W-1:0] xfer_out_q;
  logic [XCNT_W-1:0] tag_xfers_q[ADMIN_TAGS];

  // Admin tag queue
  logic mbq_valid, mbq_pop;
  tag_t mbq_tag;
  logic [MBQ_W-1:0] mbq_count;

  // Transfer requests
  tag_t ctrl_tag;
  seglen_t ctrl_len;
  logic ctrl_ok;
  logic xr_push, xr_in_ready;
  xfer_req_t xr_in;
  logic [XCNT_W-1:0] xr_count;

  // Done events
  logic xd_push;
  xfer_done_t xd_in;
  logic xd_valid, xd_pop;
  done_ent_t xd_head;
  xfer_seq_t req_seq_q;
  xfer_seq_t head_seq_q;
  logic [XFER_MAX-1:0] done_q;
  done_ent_t done_event_q[XFER_MAX];
  xfer_seq_t xd_age;
  logic xd_in_order;

  // Completions
  logic fc_push, fc_in_ready;
  fw_cpl_t fc_in;
  logic fc_valid, fc_pop;
  fw_cpl_t fc_head;
  logic cpl_valid_q;
  fw_cpl_t cpl_q;

  // ------------------------------------------------------------------
  // Register access
  // ------------------------------------------------------------------
  assign rb_ready_o = !busy_q;
  assign access = rb_valid_i && rb_ready_o;
  assign addr = rb_req_i.addr;
  assign wdata = rb_req_i.wdata;
  assign write = rb_req_i.write;
  assign in_ns = (addr[15:9] == 7'd2);
  assign ns_index = addr[NS_W+3:4];
  assign in_sqe = (addr[15:6] == 10'h021);
  assign window_open = sqe_req_q || sqe_data_q;

  assign ctrl_tag = wdata[TAG_W-1:0];
  assign ctrl_len = wdata[25:13];

  // Nothing is owned in the clear cycle, because the clear drops whatever
  // an access would queue in it.
  assign tag_owned = (ctrl_tag < TAG_W'(ADMIN_TAGS)) && owned_q[ctrl_tag[ADMIN_IDX_W-1:0]] && !clr_i;

  assign ctrl_ok = tag_owned && (ctrl_len != '0)
      && (ctrl_len <= seglen_t'(PAGE_BYTES)) && (ctrl_len[1:0] == '0)
      && (({1'b0, xfer_offset_q[PAGE_SHIFT-1:0]} + ctrl_len) <= seglen_t'(PAGE_BYTES))
      && (xfer_out_q != XCNT_W'(XFER_MAX));

  always_comb begin
    rdata = '0;
    err = 1'b0;
    immediate = 1'b1;
    xr_push = 1'b0;
    fc_push = 1'b0;
    mbq_pop = 1'b0;
    xd_pop = 1'b0;
    refuse_req = REFUSE_NONE;
    if (in_ns) begin
      case (addr[3:2])
        2'd0: rdata = ns_q[ns_index].size[31:0];
        2'd1: rdata = ns_q[ns_index].size[63:32];
        2'd2: rdata = {30'd0, ns_q[ns_index].bs4k, ns_q[ns_index].active};
        default: err = 1'b1;
      endcase
    end else if (in_sqe) begin
      immediate = write;
    end else begin
      case (addr)
        // A tag popped in the clear cycle would be dropped unowned, so none is
        A_MB_POP: begin
          rdata   = {mbq_valid && !clr_i, 21'd0, mbq_tag};
          mbq_pop = !write && mbq_valid && !clr_i;
        end
        A_MB_SEL: rdata = {22'd0, sel_q};
        A_MB_HOLD: begin
          err = write && !tag_owned;
          refuse_req = err ? REFUSE_HOLD : REFUSE_NONE;
        end
        A_MB_STATUS: begin
          rdata = {xfer_out_q == XCNT_W'(XFER_MAX), 4'd0, held_count_o, 5'd0, 11'(mbq_count)};
        end
        A_XFER_ADDR_LO: rdata = xfer_addr_q[31:0];
        A_XFER_ADDR_HI: rdata = {24'd0, xfer_addr_q[BADDR_W-1:32]};
        A_XFER_OFFSET: rdata = {10'd0, xfer_offset_q};
        A_XFER_CTRL: begin
          xr_push = write && ctrl_ok;
          err = write && !ctrl_ok;
          refuse_req = (write && !tag_owned) ? REFUSE_XFER : REFUSE_NONE;
        end
        A_XFER_DONE: begin
          rdata  = {xd_valid, xd_head.error, 20'd0, xd_head.tag};
          xd_pop = !write && xd_valid;
        end
        A_CPL_DW0: rdata = dw0_q;
        A_XFER_TOTAL: rdata = {10'd0, xfer_total_q};
        A_CPL_CTRL: begin
          fc_push = write && tag_owned && fc_in_ready;
          err = write && !fc_push;
          refuse_req = (write && !tag_owned) ? REFUSE_CPL : REFUSE_NONE;
        end
        A_MB_REFUSE:
        rdata = {refuse_q.valid, refuse_q.more, 16'd0, refuse_q.req, 2'd0, refuse_q.tag};
        default: err = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      rsp_valid_q <= 1'b0;
      sqe_req_q   <= 1'b0;
      sqe_data_q  <= 1'b0;
    end else if (clr_i) begin
      // The register bus is not cleared, so an access taken in the clear or
      // before it is answered in the next cycle. A window read whose word is
      // not yet out of the RAM reads zero.
      busy_q      <= access || window_open;
      rsp_valid_q <= access || window_open;
      sqe_req_q   <= 1'b0;
      sqe_data_q  <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      sqe_data_q  <= sqe_req_q && sqe_rd_gnt_i;
      if (access) begin
        busy_q <= 1'b1;
        if (immediate) begin
          rsp_valid_q <= 1'b1;
        end else begin
          sqe_req_q <= 1'b1;
        end
      end
      if (sqe_req_q && sqe_rd_gnt_i) begin
        sqe_req_q <= 1'b0;
      end
      if (sqe_data_q) begin
        rsp_valid_q <= 1'b1;
      end
      if (rsp_valid_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access) begin
      rsp_q.rdata <= write ? '0 : rdata;
      rsp_q.err   <= err;
      sqe_word_q  <= addr[5:2];
    end
    if (sqe_data_q) begin
      rsp_q.rdata <= ctx_rdata_i[{sqe_word_q, 5'd0}+:32];
      rsp_q.err   <= 1'b0;
    end
  end

  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;
  assign sqe_rd_req_o = sqe_req_q;
  assign sqe_rd_tag_o = sel_q;

  // ------------------------------------------------------------------
  // Namespace table, kept over a controller reset
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NUM_NS; n++) begin
        ns_q[n] <= '0;
      end
    end else if (flr_clr_i) begin
      for (int unsigned n = 0; n < NUM_NS; n++) begin
        ns_q[n] <= '0;
      end
    end else if (access && write && in_ns) begin
      case (addr[3:2])
        2'd0: ns_q[ns_index].size[31:0] <= wdata;
        2'd1: ns_q[ns_index].size[63:32] <= wdata;
        2'd2: begin
          ns_q[ns_index].active <= wdata[0];
          ns_q[ns_index].bs4k   <= wdata[1];
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < NUM_NS; n++) begin
      ns_o[n] = ns_q[n];
    end
  end

  // ------------------------------------------------------------------
  // Mailbox registers
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q         <= '0;
      xfer_addr_q   <= '0;
      xfer_offset_q <= '0;
      xfer_total_q  <= '0;
      dw0_q         <= '0;
      held_q        <= '0;
    end else if (clr_i) begin
      sel_q         <= '0;
      xfer_addr_q   <= '0;
      xfer_offset_q <= '0;
      xfer_total_q  <= '0;
      dw0_q         <= '0;
      held_q        <= '0;
    end else if (access && write) begin
      case (addr)
        A_MB_SEL: sel_q <= wdata[TAG_W-1:0];
        A_MB_HOLD: begin
          if (tag_owned) begin
            held_q[ctrl_tag[ADMIN_IDX_W-1:0]] <= wdata[31];
          end
        end
        A_XFER_ADDR_LO: xfer_addr_q[31:0] <= wdata;
        A_XFER_ADDR_HI: xfer_addr_q[BADDR_W-1:32] <= wdata[BADDR_W-33:0];
        A_XFER_OFFSET: xfer_offset_q <= {wdata[XLEN_W-1:2], 2'b00};
        A_XFER_TOTAL: xfer_total_q <= wdata[XLEN_W-1:0];
        A_CPL_DW0: dw0_q <= wdata;
        A_CPL_CTRL: begin
          if (fc_push) begin
            held_q[ctrl_tag[ADMIN_IDX_W-1:0]] <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // Tags owned by firmware, from the pop until the accepted completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else if (clr_i) begin
      owned_q <= '0;
    end else if (access) begin
      if (mbq_pop) begin
        owned_q[mbq_tag[ADMIN_IDX_W-1:0]] <= 1'b1;
      end
      if (fc_push) begin
        owned_q[ctrl_tag[ADMIN_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Refusal record, kept over the clear like the event bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refuse_q      <= '0;
      evt_refused_q <= 1'b0;
    end else begin
      evt_refused_q <= access && (refuse_req != REFUSE_NONE);
      if (access && (refuse_req != REFUSE_NONE)) begin
        if (refuse_q.valid) begin
          refuse_q.more <= 1'b1;
        end else begin
          refuse_q <= '{valid: 1'b1, more: 1'b0, req: refuse_req, tag: ctrl_tag};
        end
      end else if (access && write && (addr == A_MB_REFUSE) && wdata[31]) begin
        refuse_q <= '0;
      end
    end
  end

  assign evt_refused_o = evt_refused_q;

  always_comb begin
    held_count_o = '0;
    for (int unsigned t = 0; t < ADMIN_TAGS; t++) begin
      held_count_o = held_count_o + (TAG_W + 1)'(held_q[t]);
    end
  end

  // ------------------------------------------------------------------
  // Admin tag queue
  // ------------------------------------------------------------------
  tn_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(ADMIN_TAGS)
  ) u_mbq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (mb_valid_i),
      .in_ready_o (mb_ready_o),
      .in_data_i  (mb_tag_i),
      .out_valid_o(mbq_valid),
      .out_ready_i(access && mbq_pop),
      .out_data_o (mbq_tag),
      .count_o    (mbq_count)
  );

  assign evt_admin_cmd_o = mb_valid_i && mb_ready_o;

  // ------------------------------------------------------------------
  // Transfer requests and done events
  // ------------------------------------------------------------------
  assign xr_in = '{
          tag: ctrl_tag,
          addr: xfer_addr_q,
          offset: xfer_offset_q,
          len: ctrl_len,
          h2c: wdata[31],
          total: xfer_total_q,
          seq: req_seq_q
      };

  tn_fifo #(
      .WIDTH($bits(xfer_req_t)),
      .DEPTH(XFER_MAX)
  ) u_xr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (access && xr_push),
      .in_ready_o (xr_in_ready),
      .in_data_i  (xr_in),
      .out_valid_o(xr_valid_o),
      .out_ready_i(xr_ready_i),
      .out_data_o (xr_o),
      .count_o    (xr_count)
  );

  // Transfers finish out of order, so each request keeps the entry of its
  // number from XFER_CTRL until firmware reads its done event. An early done
  // event waits in its entry until the older ones have been read.
  assign xd_a_ready_o = 1'b1;
  assign xd_b_ready_o = !xd_a_valid_i;
  assign xd_push = xd_a_valid_i || xd_b_valid_i;
  assign xd_in = xd_a_valid_i ? xd_a_i : xd_b_i;
  assign xd_valid = done_q[head_seq_q];
  assign xd_head = done_event_q[head_seq_q];

  // Raise the event only for a done event that can be read at once
  assign xd_age = xd_in.seq - head_seq_q;

  always_comb begin
    xd_in_order = 1'b1;
    for (int unsigned k = 0; k < XFER_MAX; k++) begin
      if (xfer_seq_t'(k) < xd_age) begin
        xd_in_order = xd_in_order && done_q[head_seq_q+xfer_seq_t'(k)];
      end
    end
  end

  assign evt_xfer_done_o = xd_push && xd_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seq_q  <= '0;
      head_seq_q <= '0;
      done_q     <= '0;
    end else if (clr_i) begin
      req_seq_q  <= '0;
      head_seq_q <= '0;
      done_q     <= '0;
    end else begin
      if (access && xr_push) begin
        req_seq_q <= req_seq_q + 1'b1;
      end
      if (access && xd_pop) begin
        head_seq_q <= head_seq_q + 1'b1;
        done_q[head_seq_q] <= 1'b0;
      end
      if (xd_push) begin
        done_q[xd_in.seq] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (xd_push) begin
      done_event_q[xd_in.seq] <= '{tag: xd_in.tag, error: xd_in.error};
    end
  end

  // A transfer counts against the limit until firmware reads its done event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_out_q <= '0;
      for (int unsigned t = 0; t < ADMIN_TAGS; t++) begin
        tag_xfers_q[t] <= '0;
      end
    end else if (clr_i) begin
      xfer_out_q <= '0;
      for (int unsigned t = 0; t < ADMIN_TAGS; t++) begin
        tag_xfers_q[t] <= '0;
      end
    end else begin
      xfer_out_q <= xfer_out_q + XCNT_W'(access && xr_push) - XCNT_W'(access && xd_pop);
      for (int unsigned t = 0; t < ADMIN_TAGS; t++) begin
        tag_xfers_q[t] <= tag_xfers_q[t]
            + XCNT_W'(access && xr_push && (ctrl_tag[ADMIN_IDX_W-1:0] == ADMIN_IDX_W'(t)))
            - XCNT_W'(xd_push && (xd_in.tag[ADMIN_IDX_W-1:0] == ADMIN_IDX_W'(t)));
      end
    end
  end

  // ------------------------------------------------------------------
  // Firmware completions
  // ------------------------------------------------------------------
  assign fc_in = '{tag: ctrl_tag, status: status_t'(wdata[31:17]), dw0: dw0_q};

  // The fill level of the completion FIFO is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  // slang lint_off empty-output-connection
  tn_fifo #(
      .WIDTH($bits(fw_cpl_t)),
      .DEPTH(4)
  ) u_fc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (access && fc_push),
      .in_ready_o (fc_in_ready),
      .in_data_i  (fc_in),
      .out_valid_o(fc_valid),
      .out_ready_i(fc_pop),
      .out_data_o (fc_head),
      .count_o    ()
  );
  // slang lint_on empty-output-connection
  /* verilator lint_on PINCONNECTEMPTY */

  // The head waits for its tag's transfers, so its data is out before its CQE
  assign fc_pop = fc_valid && (tag_xfers_q[fc_head.tag[ADMIN_IDX_W-1:0]] == '0)
      && (!cpl_valid_q || cpl_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else if (clr_i) begin
      cpl_valid_q <= 1'b0;
    end else if (fc_pop) begin
      cpl_valid_q <= 1'b1;
    end else if (cpl_ready_i) begin
      cpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fc_pop) begin
      cpl_q <= fc_head;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{
          cpl: '{tag: cpl_q.tag, status: cpl_q.status, dw0: cpl_q.dw0},
          io: 1'b0,
          seq: '0
      };

  assign busy_o = busy_q || rsp_valid_q || cpl_valid_q || xr_valid_o || fc_pop;

  // Checks
  `TN_ASSERT_HANDSHAKE(MboxCplStable, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(MboxXferQueueRoom, access && xr_push, xr_in_ready, clk_i, rst_ni)
  `TN_ASSERT(MboxXferCount, int'(xr_count) + $countones(done_q) <= int'(xfer_out_q), clk_i, rst_ni)
  `TN_ASSERT(MboxSeqWindow, req_seq_q == head_seq_q + xfer_seq_t'(xfer_out_q), clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxDoneOutstanding, xd_push, XCNT_W'(xd_age) < xfer_out_q, clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxDoneOnce, xd_push, !done_q[xd_in.seq], clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxDoneAdminTag, xd_push, xd_in.tag < TAG_W'(ADMIN_TAGS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxWindowGrant, $past(sqe_req_q && !sqe_rd_gnt_i && !clr_i), sqe_rd_gnt_i,
                  clk_i, rst_ni)
  // Every access is answered by its fourth cycle, window reads and clears included
  `TN_ASSERT_IMPL(MboxAnswerBound, access, ##[1:4] rb_rsp_valid_o, clk_i, rst_ni)
  `TN_ASSERT(MboxReadyBound, !(busy_q && $past(busy_q) && $past(busy_q, 2) && $past(busy_q, 3)
             && $past(busy_q, 4)), clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxDoneExpected, xd_push, tag_xfers_q[xd_in.tag[ADMIN_IDX_W-1:0]] != '0, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(MboxPopAdminTag, access && mbq_pop, mbq_tag < TAG_W'(ADMIN_TAGS), clk_i, rst_ni)
  `TN_ASSERT(MboxHoldOwned, (held_q & ~owned_q) == '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxPushOwned, access && (xr_push || fc_push), tag_owned, clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxRefuseUnowned, access && (refuse_req != REFUSE_NONE), err && !tag_owned,
                  clk_i, rst_ni)

`ifndef SYNTHESIS
  // Tags with a command in firmware hands, from the pop until its completion
  // leaves the mailbox. Transfers may still leave after the CPL_CTRL write.
  logic [ADMIN_TAGS-1:0] live_q;
  logic cpl_leaves;

  assign cpl_leaves = cpl_valid_o && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (clr_i) begin
      live_q <= '0;
    end else begin
      if (cpl_leaves) begin
        live_q[cpl_q.tag[ADMIN_IDX_W-1:0]] <= 1'b0;
      end
      if (access && mbq_pop) begin
        live_q[mbq_tag[ADMIN_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Nothing leaves for a tag that firmware does not hold
  `TN_ASSERT(MboxOwnedLive, (owned_q & ~live_q) == '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(MboxXferLive, xr_valid_o && xr_ready_i,
                  (xr_o.tag < TAG_W'(ADMIN_TAGS)) && live_q[xr_o.tag[ADMIN_IDX_W-1:0]], clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(MboxCplLive, cpl_leaves,
                  (cpl_q.tag < TAG_W'(ADMIN_TAGS)) && live_q[cpl_q.tag[ADMIN_IDX_W-1:0]], clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(MboxPopNotLive, access && mbq_pop, !live_q[mbq_tag[ADMIN_IDX_W-1:0]], clk_i,
                  rst_ni)
`endif

endmodule
