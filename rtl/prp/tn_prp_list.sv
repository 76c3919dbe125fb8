// PRP list reader
//
// The walker visits contexts in request order and reads each one's PRP
// list into its 64-entry window, at most 512 bytes a read and never across a
// 512-byte block, so no read is over 16 beats. At a list page end it waits
// for the chain pointer before going on. Returning beats are spread over the
// four entry banks, one entry per bank, and the read table says which
// context and entries each beat holds.
module tn_prp_list
  import tn_pkg::*;
  import tn_prp_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clr_i,
    output logic                      busy_o,
    output logic                      idle_o,
    input  ctx_ptr_t                  head_i,
    input  ctx_ptr_t                  tail_i,
    input  kidx_t                     need_k_i,
    input  logic                      release_i,
    output ctx_idx_t                  walk_o,
    input  logic                      walk_list_i,
    input  logic                      walk_stop_i,
    input  haddr_t                    walk_prp2_i,
    input  kidx_t                     walk_lastk_i,
    input  logic                      walk_more_i,
    output logic                      walk_err_o,
    output kidx_t                     walk_err_k_o,
    input  logic                      hold_i,
    output logic       [PRP_CTXS-1:0] ctx_reading_o,
    output logic                      hrd_valid_o,
    input  logic                      hrd_ready_i,
    output hrd_req_t                  hrd_o,
    input  logic                      hrdb_valid_i,
    output logic                      hrdb_ready_o,
    input  hrd_beat_t                 hrdb_i,
    output logic       [   BANKS-1:0] bank_we_o,
    output bank_addr_t [   BANKS-1:0] bank_waddr_o,
    output entry_t     [   BANKS-1:0] bank_wdata_o,
    output logic                      beat_valid_o,
    output ctx_idx_t                  beat_ctx_o,
    output logic       [     WIN-1:0] beat_set_o,
    output logic                      beat_err_o,
    output logic                      beat_err_xfer_o,
    output kidx_t                     beat_err_k_o
);

  `include "tn_assert.svh"

  localparam int unsigned READS = 16;
  localparam int unsigned READ_IDX_W = $clog2(READS);
  localparam int unsigned SLOTS_W = 10;
  localparam int unsigned NUM_W = WIN_W + 1;
  localparam int unsigned LIST_SLOTS = PAGE_BYTES / 8;

  typedef logic [READ_IDX_W-1:0] read_idx_t;

  typedef enum logic [1:0] {
    W_IDLE,
    W_RUN,
    W_ISSUE,
    W_CHAIN
  } walk_e;

  // ------------------------------------------------------------------
  // List read table
  // ------------------------------------------------------------------
  logic [READS-1:0] read_valid;
  ctx_idx_t read_ctx_q[READS];
  kidx_t read_k_q[READS];
  logic [1:0] read_lane_q[READS];
  logic [NUM_W-1:0] read_num_q[READS];
  logic [READS-1:0] read_chain_q;
  logic read_free_any;
  read_idx_t read_free_idx;


  // ------------------------------------------------------------------
  // Walker
  // ------------------------------------------------------------------
  walk_e walk_state_q, walk_state_d;
  ctx_ptr_t walk_q, walk_d;
  ctx_idx_t w;
  haddr_t read_addr_q, read_addr_d;
  kidx_t next_k_q, next_k_d;
  kidx_t remain_q, remain_d;
  logic [SLOTS_W-1:0] slots_q, slots_d;
  read_idx_t chain_read_q, chain_read_d;
  haddr_t chain_ptr_q;
  hrd_req_t hrd_q, hrd_d;
  blen_t hrd_len_q;
  read_idx_t issue_read_q, issue_read_d;
  logic [NUM_W-1:0] issue_num_q, issue_num_d;
  logic issue_chain_q, issue_chain_d;
  logic walk_busy;
  logic read_issue;

  assign w = walk_q[CTX_IDX_W-1:0];

  kidx_t run_base;
  logic [K_W:0] run_room;
  logic [NUM_W-1:0] run_block;
  logic run_chain_here;
  kidx_t run_data;
  logic [NUM_W-1:0] run_num;
  logic [NUM_W-1:0] run_natural;
  logic run_take_chain;
  logic run_can_issue;
  logic [NUM_W:0] run_slots;
  logic [9:0] run_bytes;

  always_comb begin
    run_base = (walk_q == head_i) ? need_k_i : kidx_t'(1);
    run_room = (K_W + 1)'(run_base) + (K_W + 1)'(WIN) - (K_W + 1)'(next_k_q);
    run_block = NUM_W'(WIN) - NUM_W'(read_addr_q[8:3]);
    // The command may go on past this request, in which case a page end we
    // reach with our own last entry still holds a chain pointer
    run_chain_here = (remain_q > kidx_t'(slots_q)) || (walk_more_i && remain_q == kidx_t'(slots_q));
    run_data = run_chain_here ? kidx_t'(slots_q) - 1'b1 : remain_q;
    run_natural = run_block;
    if (run_data < kidx_t'(run_natural)) begin
      run_natural = NUM_W'(run_data);
    end
    run_num = run_natural;
    if (run_room < (K_W + 1)'(run_num)) begin
      run_num = NUM_W'(run_room);
    end
    run_take_chain = run_chain_here && (kidx_t'(run_num) == run_data) && (run_num < run_block);

    // Wait for a quarter window rather than trickle single entries
    run_can_issue = (run_num != '0 || run_take_chain) && read_free_any && !hold_i
        && (run_num == run_natural || run_num >= NUM_W'(WIN / 4));
    run_slots = (NUM_W + 1)'(run_num) + (NUM_W + 1)'(run_take_chain);
    run_bytes = 10'(run_slots) << 3;
  end

  assign read_issue = (walk_state_q == W_ISSUE) && hrd_ready_i;

  always_comb begin
    ctx_reading_o = '0;
    for (int unsigned i = 0; i < READS; i++) begin
      if (read_valid[i]) begin
        ctx_reading_o[read_ctx_q[i]] = 1'b1;
      end
    end
    if (walk_state_q == W_ISSUE) begin
      ctx_reading_o[w] = 1'b1;
    end
  end

  always_comb begin
    walk_state_d = walk_state_q;
    walk_d = walk_q;
    read_addr_d = read_addr_q;
    next_k_d = next_k_q;
    remain_d = remain_q;
    slots_d = slots_q;
    chain_read_d = chain_read_q;
    hrd_d = hrd_q;
    hrd_d.len = hrd_len_q;
    issue_read_d = issue_read_q;
    issue_num_d = issue_num_q;
    issue_chain_d = issue_chain_q;
    walk_err_o = 1'b0;
    walk_err_k_o = kidx_t'(1);
    walk_busy = 1'b0;

    case (walk_state_q)
      W_IDLE: begin
        if (walk_q != tail_i) begin
          walk_busy = 1'b1;
          if (!walk_list_i || walk_stop_i) begin
            walk_d = walk_q + 1'b1;
          end else if (walk_prp2_i[2:0] != '0) begin
            // A list pointer must be qword aligned
            walk_err_o = 1'b1;
            walk_d = walk_q + 1'b1;
          end else begin
            read_addr_d = walk_prp2_i;
            next_k_d = kidx_t'(1);
            remain_d = walk_lastk_i;
            slots_d = SLOTS_W'(LIST_SLOTS) - SLOTS_W'(walk_prp2_i[PAGE_SHIFT-1:3]);
            walk_state_d = W_RUN;
          end
        end
      end

      W_RUN: begin
        if (walk_stop_i || remain_q == '0) begin
          walk_busy = 1'b1;
          walk_d = walk_q + 1'b1;
          walk_state_d = W_IDLE;
        end else if (run_can_issue) begin
          walk_busy = 1'b1;
          hrd_d.addr = read_addr_q;
          hrd_d.len = blen_t'((10'(read_addr_q[4:0]) + run_bytes - 1'b1) >> 5);
          hrd_d.ctx = rctx_t'(read_free_idx);
          issue_read_d = read_free_idx;
          issue_num_d = run_num;
          issue_chain_d = run_take_chain;
          walk_state_d = W_ISSUE;
        end
      end

      W_ISSUE: begin
        walk_busy = 1'b1;
        if (hrd_ready_i) begin
          next_k_d = next_k_q + kidx_t'(issue_num_q);
          remain_d = remain_q - kidx_t'(issue_num_q);
          slots_d = slots_q - SLOTS_W'(issue_num_q) - SLOTS_W'(issue_chain_q);
          read_addr_d[PAGE_SHIFT-1:0] = read_addr_q[PAGE_SHIFT-1:0]
              + (PAGE_SHIFT'(issue_num_q) << 3) + (PAGE_SHIFT'(issue_chain_q) << 3);
          chain_read_d = issue_read_q;
          walk_state_d = issue_chain_q ? W_CHAIN : W_RUN;
        end
      end

      W_CHAIN: begin
        if (!read_valid[chain_read_q]) begin
          walk_busy = 1'b1;
          if (walk_stop_i) begin
            walk_d = walk_q + 1'b1;
            walk_state_d = W_IDLE;
          end else begin
            read_addr_d = chain_ptr_q;
            slots_d = SLOTS_W'(LIST_SLOTS);
            walk_state_d = W_RUN;
          end
        end
      end

      default: walk_state_d = W_IDLE;
    endcase

    // The walker never stays on a context the emitter has let go
    if (release_i && walk_q == head_i) begin
      walk_d = head_i + 1'b1;
      walk_state_d = W_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= W_IDLE;
      walk_q <= '0;
      chain_read_q <= '0;
    end else if (clr_i) begin
      walk_state_q <= W_IDLE;
      walk_q <= '0;
      chain_read_q <= '0;
    end else begin
      walk_state_q <= walk_state_d;
      walk_q <= walk_d;
      chain_read_q <= chain_read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q <= read_addr_d;
    next_k_q <= next_k_d;
    remain_q <= remain_d;
    slots_q <= slots_d;
    hrd_q <= hrd_d;
    issue_read_q <= issue_read_d;
    issue_num_q <= issue_num_d;
    issue_chain_q <= issue_chain_d;
  end

  // tn_hif takes the request length into its read credits, so it has a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hrd_len_q <= '0;
    end else begin
      hrd_len_q <= hrd_d.len;
    end
  end

  assign hrd_valid_o = (walk_state_q == W_ISSUE);
  assign hrd_o = '{addr: hrd_q.addr, len: hrd_len_q, ctx: hrd_q.ctx};

  // ------------------------------------------------------------------
  // List beats
  // ------------------------------------------------------------------
  // The b1 signals are the registered beat stage of the read table
  logic b1_valid_q;
  data_t b1_data_q;
  read_idx_t b1_read_q;
  logic b1_bad_q;
  logic [3:0] b1_beat_q;

  assign hrdb_ready_o = 1'b1;

  // The table frees an entry on its last beat, and the list walker has no
  // other use for the flag
  /* verilator lint_off PINCONNECTEMPTY */
  // slang lint_off empty-output-connection
  tn_prp_rtab #(
      .READS(READS)
  ) u_rtab (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .issue_i     (read_issue),
      .issue_idx_i (issue_read_q),
      .hrdb_valid_i(hrdb_valid_i),
      .hrdb_i      (hrdb_i),
      .valid_o     (read_valid),
      .free_any_o  (read_free_any),
      .free_idx_o  (read_free_idx),
      .beat_valid_o(b1_valid_q),
      .beat_data_o (b1_data_q),
      .beat_read_o (b1_read_q),
      .beat_last_o (),
      .beat_bad_o  (b1_bad_q),
      .beat_num_o  (b1_beat_q)
  );
  // slang lint_on empty-output-connection
  /* verilator lint_on PINCONNECTEMPTY */

  // Lane to bank mapping
  kidx_t b2_k;
  logic [1:0] b2_lane0;
  logic [NUM_W-1:0] b2_num;
  logic [1:0] b2_rot;
  logic chain_hit;
  haddr_t chain_word;

  always_comb begin
    beat_ctx_o = read_ctx_q[b1_read_q];
    b2_k = read_k_q[b1_read_q];
    b2_lane0 = read_lane_q[b1_read_q];
    b2_num = read_num_q[b1_read_q];
    b2_rot = 2'(b2_k - 1'b1) - b2_lane0;
    bank_we_o = '0;
    beat_set_o = '0;
    chain_hit = 1'b0;
    chain_word = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [1:0] lane;
      logic signed [8:0] slot;
      logic [WIN_W-1:0] k_index;
      lane = 2'(b) - b2_rot;
      slot = $signed({3'b0, b1_beat_q, 2'b00}) + $signed({7'b0, lane}) - $signed({7'b0, b2_lane0});
      k_index = WIN_W'(b2_k - 1'b1 + kidx_t'(slot));
      bank_waddr_o[b] = {beat_ctx_o, k_index[WIN_W-1:2]};
      bank_wdata_o[b] = b1_data_q[{lane, 6'b0}+:64];
      if (b1_valid_q && !b1_bad_q && slot >= 0 && slot < $signed({2'b0, b2_num})) begin
        bank_we_o[b] = 1'b1;
        beat_set_o[k_index] = 1'b1;
      end
      if (b1_valid_q && !b1_bad_q && read_chain_q[b1_read_q] && slot == $signed(
              {2'b0, b2_num}
          )) begin
        chain_hit  = 1'b1;
        chain_word = b1_data_q[{lane, 6'b0}+:64];
      end
    end
    beat_err_o = 1'b0;
    beat_err_xfer_o = 1'b0;
    beat_err_k_o = b2_k;
    if (b1_valid_q && b1_bad_q) begin
      beat_err_o = 1'b1;
      beat_err_xfer_o = 1'b1;
    end else if (chain_hit && chain_word[PAGE_SHIFT-1:0] != '0) begin
      beat_err_o   = 1'b1;
      beat_err_k_o = b2_k + kidx_t'(b2_num);
    end
  end

  always_ff @(posedge clk_i) begin
    if (chain_hit) begin
      chain_ptr_q <= chain_word;
    end
  end

  // Read table fields
  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      read_ctx_q[issue_read_q] <= w;
      read_k_q[issue_read_q] <= next_k_q;
      read_lane_q[issue_read_q] <= read_addr_q[4:3];
      read_num_q[issue_read_q] <= issue_num_q;
      read_chain_q[issue_read_q] <= issue_chain_q;
    end
  end

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign walk_o = w;
  assign beat_valid_o = b1_valid_q;
  assign busy_o = walk_busy || b1_valid_q;
  assign idle_o = (read_valid == '0) && !b1_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(HrdStable, hrd_valid_o, hrd_ready_i, hrd_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(ListReadInPage, hrd_valid_o,
                  (8'(hrd_o.addr[PAGE_SHIFT-1:5]) + 8'(hrd_o.len)) < 8'd128, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ListReadIn512, hrd_valid_o, (5'(hrd_o.addr[8:5]) + 5'(hrd_o.len)) < 5'd16, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(WalkerLeftHead, release_i && walk_q == head_i,
                  walk_state_q == W_IDLE || walk_state_q == W_RUN, clk_i, rst_ni)
  `TN_ASSERT_IMPL(WalkerOnLiveContext, walk_state_q != W_IDLE, walk_q != tail_i, clk_i, rst_ni)
  `TN_ASSERT(WalkerInRing, (walk_q - head_i) <= (tail_i - head_i), clk_i, rst_ni)

endmodule
