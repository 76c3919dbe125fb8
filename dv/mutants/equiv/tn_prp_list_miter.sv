// Miter of an unchanged and a faulty tn_prp_list under the host read rules
module tn_prp_list_miter
  import tn_pkg::*;
  import tn_prp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clr_i,
    input ctx_ptr_t  head_i,
    input ctx_ptr_t  tail_i,
    input kidx_t     need_k_i,
    input logic      release_i,
    input logic      walk_list_i,
    input logic      walk_stop_i,
    input haddr_t    walk_prp2_i,
    input kidx_t     walk_lastk_i,
    input logic      walk_more_i,
    input logic      hold_i,
    input logic      hrd_ready_i,
    input logic      hrdb_valid_i,
    input hrd_beat_t hrdb_i
);

  localparam int unsigned READS = 16;
  localparam int unsigned READ_IDX_W = $clog2(READS);
  localparam logic [1:0] W_IDLE = 2'd0;
  localparam logic [1:0] W_RUN = 2'd1;
  localparam logic [1:0] W_ISSUE = 2'd2;
  localparam logic [1:0] W_CHAIN = 2'd3;

  typedef struct packed {
    logic                   busy;
    logic                   idle;
    ctx_idx_t               walk;
    logic                   walk_err;
    kidx_t                  walk_err_k;
    logic [PRP_CTXS-1:0]    ctx_reading;
    logic                   hrd_valid;
    hrd_req_t               hrd;
    logic                   hrdb_ready;
    logic [BANKS-1:0]       bank_we;
    bank_addr_t [BANKS-1:0] bank_waddr;
    entry_t [BANKS-1:0]     bank_wdata;
    logic                   beat_valid;
    ctx_idx_t               beat_ctx;
    logic [WIN-1:0]         beat_set;
    logic                   beat_err;
    logic                   beat_err_xfer;
    kidx_t                  beat_err_k;
  } outputs_t;

  outputs_t gold_out, gate_out;

  tn_prp_list u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .busy_o         (gold_out.busy),
      .idle_o         (gold_out.idle),
      .head_i         (head_i),
      .tail_i         (tail_i),
      .need_k_i       (need_k_i),
      .release_i      (release_i),
      .walk_o         (gold_out.walk),
      .walk_list_i    (walk_list_i),
      .walk_stop_i    (walk_stop_i),
      .walk_prp2_i    (walk_prp2_i),
      .walk_lastk_i   (walk_lastk_i),
      .walk_more_i    (walk_more_i),
      .hold_i         (hold_i),
      .walk_err_o     (gold_out.walk_err),
      .walk_err_k_o   (gold_out.walk_err_k),
      .ctx_reading_o  (gold_out.ctx_reading),
      .hrd_valid_o    (gold_out.hrd_valid),
      .hrd_ready_i    (hrd_ready_i),
      .hrd_o          (gold_out.hrd),
      .hrdb_valid_i   (hrdb_valid_i),
      .hrdb_ready_o   (gold_out.hrdb_ready),
      .hrdb_i         (hrdb_i),
      .bank_we_o      (gold_out.bank_we),
      .bank_waddr_o   (gold_out.bank_waddr),
      .bank_wdata_o   (gold_out.bank_wdata),
      .beat_valid_o   (gold_out.beat_valid),
      .beat_ctx_o     (gold_out.beat_ctx),
      .beat_set_o     (gold_out.beat_set),
      .beat_err_o     (gold_out.beat_err),
      .beat_err_xfer_o(gold_out.beat_err_xfer),
      .beat_err_k_o   (gold_out.beat_err_k)
  );

  tn_prp_list u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .busy_o         (gate_out.busy),
      .idle_o         (gate_out.idle),
      .head_i         (head_i),
      .tail_i         (tail_i),
      .need_k_i       (need_k_i),
      .release_i      (release_i),
      .walk_o         (gate_out.walk),
      .walk_list_i    (walk_list_i),
      .walk_stop_i    (walk_stop_i),
      .walk_prp2_i    (walk_prp2_i),
      .walk_lastk_i   (walk_lastk_i),
      .walk_more_i    (walk_more_i),
      .hold_i         (hold_i),
      .walk_err_o     (gate_out.walk_err),
      .walk_err_k_o   (gate_out.walk_err_k),
      .ctx_reading_o  (gate_out.ctx_reading),
      .hrd_valid_o    (gate_out.hrd_valid),
      .hrd_ready_i    (hrd_ready_i),
      .hrd_o          (gate_out.hrd),
      .hrdb_valid_i   (hrdb_valid_i),
      .hrdb_ready_o   (gate_out.hrdb_ready),
      .hrdb_i         (hrdb_i),
      .bank_we_o      (gate_out.bank_we),
      .bank_waddr_o   (gate_out.bank_waddr),
      .bank_wdata_o   (gate_out.bank_wdata),
      .beat_valid_o   (gate_out.beat_valid),
      .beat_ctx_o     (gate_out.beat_ctx),
      .beat_set_o     (gate_out.beat_set),
      .beat_err_o     (gate_out.beat_err),
      .beat_err_xfer_o(gate_out.beat_err_xfer),
      .beat_err_k_o   (gate_out.beat_err_k)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Host reads: each accepted read gets exactly len + 1 beats, in order,
  // with last on the final one
  logic  [READS-1:0] outstanding_q;
  blen_t [READS-1:0] len_q;
  blen_t [READS-1:0] count_q;
  logic [READ_IDX_W-1:0] issue_idx, beat_idx;

  assign issue_idx = gold_out.hrd.ctx[READ_IDX_W-1:0];
  assign beat_idx  = hrdb_i.ctx[READ_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      len_q <= '0;
      count_q <= '0;
    end else begin
      if (hrdb_valid_i) begin
        count_q[beat_idx] <= count_q[beat_idx] + 1'b1;
        if (hrdb_i.last) begin
          outstanding_q[beat_idx] <= 1'b0;
        end
      end
      if (gold_out.hrd_valid && hrd_ready_i) begin
        outstanding_q[issue_idx] <= 1'b1;
        len_q[issue_idx] <= gold_out.hrd.len;
        count_q[issue_idx] <= '0;
      end
    end
  end

  // The error latch of tn_prp: a failed list beat or a bad list pointer stops
  // the walker on that context until the context is released
  logic [PRP_CTXS-1:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (clr_i) begin
      err_q <= '0;
    end else begin
      if (gold_out.walk_err) begin
        err_q[gold_out.walk] <= 1'b1;
      end
      if (gold_out.beat_err) begin
        err_q[gold_out.beat_ctx] <= 1'b1;
      end
      if (release_i) begin
        err_q[head_i[CTX_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // State that must match, chain_ptr_q apart
  logic same_state;

  always_comb begin
    same_state = (u_gold.walk_state_q == u_gate.walk_state_q) && (u_gold.walk_q == u_gate.walk_q)
        && (u_gold.chain_read_q == u_gate.chain_read_q)
        && (u_gold.read_addr_q == u_gate.read_addr_q) && (u_gold.next_k_q == u_gate.next_k_q)
        && (u_gold.remain_q == u_gate.remain_q) && (u_gold.slots_q == u_gate.slots_q)
        && (u_gold.hrd_q == u_gate.hrd_q) && (u_gold.issue_read_q == u_gate.issue_read_q)
        && (u_gold.issue_num_q == u_gate.issue_num_q)
        && (u_gold.issue_chain_q == u_gate.issue_chain_q)
        && (u_gold.u_rtab.valid_q == u_gate.u_rtab.valid_q)
        && (u_gold.read_chain_q == u_gate.read_chain_q)
        && (u_gold.b1_valid_q == u_gate.b1_valid_q) && (u_gold.b1_data_q == u_gate.b1_data_q)
        && (u_gold.b1_read_q == u_gate.b1_read_q) && (u_gold.u_rtab.beat_last_o == u_gate.u_rtab.beat_last_o)
        && (u_gold.b1_bad_q == u_gate.b1_bad_q) && (u_gold.b1_beat_q == u_gate.b1_beat_q);
    for (int i = 0; i < int'(READS); i++) begin
      same_state = same_state && (u_gold.read_ctx_q[i] == u_gate.read_ctx_q[i])
          && (u_gold.read_k_q[i] == u_gate.read_k_q[i])
          && (u_gold.read_lane_q[i] == u_gate.read_lane_q[i])
          && (u_gold.read_num_q[i] == u_gate.read_num_q[i])
          && (u_gold.u_rtab.count_q[i] == u_gate.u_rtab.count_q[i]);
    end
  end

  // Context ring of tn_prp: both pointers start at zero after a reset or a
  // clear, the head moves only on a release and the tail by one at most
  ctx_ptr_t head_q, tail_q;
  logic release_q, clr_q;

  always_ff @(posedge clk_i) begin
    head_q <= head_i;
    tail_q <= tail_i;
    release_q <= release_i;
    clr_q <= clr_i;
  end

  // Beats of a list read that carries num entries, plus the chain pointer
  // when chain is set, starting at qword lane of its first beat
  function automatic blen_t beats(logic [1:0] lane, logic [WIN_W:0] num, logic chain);
    return blen_t'(((10'(lane) << 3) + (10'(num) << 3) + (10'(chain) << 3) - 10'd1) >> 5);
  endfunction

  function automatic logic fits(logic [1:0] lane, logic [WIN_W:0] num, logic chain);
    return (8'(num) + 8'(chain) != 8'd0) && (8'(lane) + 8'(num) + 8'(chain) <= 8'(WIN));
  endfunction

  logic [PRP_CTXS-1:0] head_onehot;
  ctx_idx_t walk_idx;
  logic [READ_IDX_W-1:0] chain_read, issue_read;
  logic chain_used;
  logic tables_ok;

  assign head_onehot = PRP_CTXS'(1) << head_i[CTX_IDX_W-1:0];
  assign walk_idx = u_gold.walk_q[CTX_IDX_W-1:0];
  assign chain_read = u_gold.chain_read_q;
  assign issue_read = u_gold.issue_read_q;

  // The chain pointer is loaded in the cycle after the chain read ends,
  // unless the walker is stopped
  assign chain_used = (u_gold.walk_state_q == W_CHAIN) && !u_gold.u_rtab.valid_q[chain_read]
      && !walk_stop_i;

  // Read table, list beat stage and host reads agree
  always_comb begin
    tables_ok = (u_gold.u_rtab.valid_q == (outstanding_q | ((u_gold.b1_valid_q && u_gold.u_rtab.beat_last_o) ?
        (READS'(1) << u_gold.b1_read_q) : '0)));
    for (int i = 0; i < int'(READS); i++) begin
      if (outstanding_q[i]) begin
        tables_ok = tables_ok && (u_gold.u_rtab.count_q[i] == 4'(count_q[i])) && (count_q[i] <= len_q[i]);
      end else begin
        tables_ok = tables_ok && (u_gold.u_rtab.count_q[i] == '0);
      end
      if (u_gold.u_rtab.valid_q[i]) begin
        tables_ok = tables_ok &&
            fits(u_gold.read_lane_q[i], u_gold.read_num_q[i], u_gold.read_chain_q[i]) && (
            len_q[i] == beats(u_gold.read_lane_q[i], u_gold.read_num_q[i], u_gold.read_chain_q[i]));
      end
    end
    if (u_gold.b1_valid_q) begin
      tables_ok = tables_ok && u_gold.u_rtab.valid_q[u_gold.b1_read_q]
          && (u_gold.u_rtab.beat_last_o == (4'(u_gold.b1_beat_q) == 4'(len_q[u_gold.b1_read_q])))
          && (u_gold.u_rtab.beat_last_o != outstanding_q[u_gold.b1_read_q]);
      if (!u_gold.u_rtab.beat_last_o) begin
        tables_ok = tables_ok && (4'(count_q[u_gold.b1_read_q]) == u_gold.b1_beat_q + 4'd1);
      end
    end
  end

  always_comb begin
    // Both copies start with the same power-up values
    if (!started_q) begin
      assume (same_state && (u_gold.chain_ptr_q == u_gate.chain_ptr_q));
    end

    assume (rst_ni == started_q);
    if (!started_q || clr_q) begin
      assume (head_i == '0 && tail_i == '0);
    end else begin
      assume (head_i == head_q + ctx_ptr_t'(release_q));
      assume (tail_i == tail_q || tail_i == tail_q + 1'b1);
    end
    assume ((tail_i - head_i) <= ctx_ptr_t'(PRP_CTXS));
    assume (!release_i || (head_i != tail_i && (gold_out.ctx_reading & head_onehot) == '0));

    if (rst_ni) begin
      assume (!hrdb_valid_i || (outstanding_q[beat_idx] && (hrdb_i.ctx >> READ_IDX_W) == '0
          && hrdb_i.last == (count_q[beat_idx] == len_q[beat_idx])));
      // A controller clear comes only once list reads have stopped and every
      // host read has returned
      assume (!clr_i || (outstanding_q == '0 && !gold_out.hrd_valid));
      assume (!err_q[gold_out.walk] || walk_stop_i);

      assert (gold_out == gate_out);
      assert (same_state);
      assert (!chain_used || (u_gold.chain_ptr_q == u_gate.chain_ptr_q));

      // Helpers for the induction
      assert ((u_gold.walk_q - head_i) <= (tail_i - head_i));
      assert (u_gold.walk_state_q == W_IDLE || u_gold.walk_q != tail_i);
      assert (tables_ok);
      assert (!chain_used || u_gold.chain_ptr_q[PAGE_SHIFT-1:0] == '0);
      if (u_gold.walk_state_q == W_CHAIN && u_gold.u_rtab.valid_q[chain_read]) begin
        assert (u_gold.read_chain_q[chain_read] && u_gold.read_ctx_q[chain_read] == walk_idx);
      end
      if (u_gold.walk_state_q == W_RUN || u_gold.walk_state_q == W_ISSUE) begin
        assert (u_gold.read_addr_q[2:0] == '0);
      end
      if (u_gold.walk_state_q == W_ISSUE) begin
        assert (!u_gold.u_rtab.valid_q[issue_read] && !outstanding_q[issue_read]
            && u_gold.hrd_q.addr == u_gold.read_addr_q
            && u_gold.hrd_q.ctx == rctx_t'(issue_read)
            && fits(u_gold.read_addr_q[4:3], u_gold.issue_num_q, u_gold.issue_chain_q) &&
            u_gold.hrd_q.len ==
            beats(u_gold.read_addr_q[4:3], u_gold.issue_num_q, u_gold.issue_chain_q));
      end
    end
  end

endmodule

// The gate copy comes from the gate library
config tn_prp_list_equiv;
  design work.tn_prp_list_miter;
  instance tn_prp_list_miter.u_gate use gate.tn_prp_list;
endconfig
