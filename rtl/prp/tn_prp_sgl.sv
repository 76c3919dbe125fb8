// SGL segment walker and descriptor buffer
//
// The walker visits contexts in request order and reads the segments of each
// SGL context into its 32-descriptor window, at most 512 bytes a read and
// never across a 512-byte block. When a read carries the last descriptor of a
// segment that is not a last segment, we wait for it and continue at the
// segment it names. Beats are written to two banks by descriptor parity, and
// a read's descriptors become visible to the emitter only once all of its
// beats are in, marked at fault if any beat failed.
module tn_prp_sgl
  import tn_pkg::*;
  import tn_prp_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clr_i,
    input  logic                     ret_i,
    input  logic                     hrd_en_i,
    output logic                     busy_o,
    output logic                     idle_o,
    input  ctx_ptr_t                 head_i,
    input  ctx_ptr_t                 tail_i,
    input  logic                     release_i,
    output ctx_idx_t                 walk_o,
    input  logic                     walk_sgl_i,
    input  logic                     walk_skip_i,
    input  haddr_t                   walk_addr_i,
    input  haddr_t                   walk_word_i,
    input  logic                     list_issue_i,
    output logic                     issue_hold_o,
    output logic      [PRP_CTXS-1:0] ctx_reading_o,
    output logic                     hrd_valid_o,
    input  logic                     hrd_ready_i,
    output hrd_req_t                 hrd_o,
    input  logic                     hrdb_valid_i,
    input  hrd_beat_t                hrdb_i,
    input  sgl_pos_t                 emit_pos_i,
    input  logic                     emit_halt_i,
    input  logic                     emit_clear_i,
    input  sgl_slot_t                emit_clear_slot_i,
    input  logic                     emit_re_i,
    input  sgl_slot_t                emit_rslot_i,
    output sgl_desc_t [         1:0] emit_pair_o,
    output logic      [ SGL_WIN-1:0] head_valid_o,
    output logic      [ SGL_WIN-1:0] head_fault_o
);

  `include "tn_assert.svh"

  localparam int unsigned SEG_W = 32;
  localparam int unsigned NUM_W = SGL_WIN_W + 1;
  localparam int unsigned BLOCK_DESCS = HOST_RD_MAX_BYTES / 16;

  typedef logic [NUM_W-1:0] num_t;

  typedef enum logic [1:0] {
    W_IDLE,
    W_RUN,
    W_ISSUE,
    W_CHAIN
  } walk_e;

  // A Segment or Last Segment descriptor that we can follow
  function automatic logic names_segment(sgl_desc_t d);
    logic known;
    known = sgl_known(d.kind, d.subtype);
    return known && sgl_is_segment(d.kind) && sgl_segment_ok(d.addr[3:0], d.len);
  endfunction

  ctx_idx_t h;
  assign h = head_i[CTX_IDX_W-1:0];

  // ------------------------------------------------------------------
  // Segment read table
  // ------------------------------------------------------------------
  logic [SGL_READS-1:0] read_valid;
  ctx_idx_t read_ctx_q[SGL_READS];
  sgl_slot_t read_slot_q[SGL_READS];
  logic [SGL_READS-1:0] read_lane_q;
  num_t read_num_q[SGL_READS];
  logic [SGL_READS-1:0] read_seg_end_q;
  logic [SGL_READS-1:0] read_in_last_q;
  logic [SGL_WIN-1:0] read_mask_q[SGL_READS];
  logic [SGL_READS-1:0] read_bad_q;
  logic read_free_any;
  sgl_read_t read_free_idx;

  // ------------------------------------------------------------------
  // Walker
  // ------------------------------------------------------------------
  walk_e walk_state_q, walk_state_d;
  ctx_ptr_t walk_q, walk_d;
  ctx_idx_t w;
  haddr_t seg_addr_q, seg_addr_d;
  logic [SEG_W-1:0] seg_left_q, seg_left_d;
  logic seg_last_q, seg_last_d;
  sgl_pos_t walk_pos_q, walk_pos_d;
  sgl_read_t chain_read_q, chain_read_d;
  sgl_desc_t chain_desc_q;
  logic chain_bad_q;
  hrd_req_t hrd_q, hrd_d;
  blen_t hrd_len_q;
  sgl_read_t issue_read_q, issue_read_d;
  num_t issue_num_q, issue_num_d;
  logic issue_seg_end_q, issue_seg_end_d;
  logic [SGL_WIN-1:0] issue_mask_q, issue_mask_d;
  logic taken_q;
  logic [PRP_CTXS-1:0] halt_q, halt_d;
  logic walk_busy;
  logic read_issue;
  logic walk_stop;

  sgl_desc_t first_desc;
  sgl_desc_t next_seg;
  logic next_seg_ok;
  sgl_pos_t run_base;
  sgl_pos_t run_room;
  num_t run_block;
  logic [SEG_W-5:0] run_seg_descs;
  num_t run_natural;
  num_t run_num;
  logic run_ready;
  logic run_can_issue;
  logic [9:0] run_bytes;
  logic [SGL_WIN-1:0] run_fill;
  logic [SGL_WIN-1:0] run_mask;

  assign w = walk_q[CTX_IDX_W-1:0];
  assign first_desc = sgl_desc_t'({walk_word_i, walk_addr_i});
  assign next_seg = (walk_state_q == W_CHAIN) ? chain_desc_q : first_desc;
  assign next_seg_ok = names_segment(next_seg);
  assign walk_stop = walk_skip_i || halt_q[w] || !hrd_en_i;

  always_comb begin
    run_base = (walk_q == head_i) ? emit_pos_i : '0;
    run_room = sgl_pos_t'(SGL_WIN) - (walk_pos_q - run_base);
    run_block = num_t'(BLOCK_DESCS) - num_t'(seg_addr_q[8:4]);
    run_seg_descs = seg_left_q[SEG_W-1:4];
    run_natural = run_block;
    if (run_seg_descs < (SEG_W - 4)'(run_block)) begin
      run_natural = num_t'(run_seg_descs);
    end
    run_num = run_natural;
    if (run_room < run_num) begin
      run_num = run_room;
    end

    // A read that stops short of the segment end ends on a beat, so every
    // descriptor it brings in is one we asked for
    if (run_num != '0 && (SEG_W - 4)'(run_num) != run_seg_descs && (run_num[0] ^ seg_addr_q[4])) begin
      run_num = run_num - 1'b1;
    end

    // Wait for a quarter window rather than trickle single descriptors, and
    // leave the list walker one cycle after each of our reads
    run_ready = (run_num != '0) && read_free_any
        && (run_num == run_natural || run_num >= num_t'(SGL_WIN / 4));
    run_can_issue = run_ready && !list_issue_i && !taken_q;
    run_bytes = 10'(run_num) << 4;

    // Window slots the read fills, rotated to its first slot
    for (int unsigned i = 0; i < SGL_WIN; i++) begin
      run_fill[i] = (num_t'(i) < run_num);
    end
    run_mask = SGL_WIN'(({run_fill, run_fill} << walk_pos_q[SGL_WIN_W-1:0]) >> SGL_WIN);
  end

  assign read_issue = (walk_state_q == W_ISSUE) && hrd_ready_i;

  always_comb begin
    ctx_reading_o = '0;
    for (int unsigned i = 0; i < SGL_READS; i++) begin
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
    seg_addr_d = seg_addr_q;
    seg_left_d = seg_left_q;
    seg_last_d = seg_last_q;
    walk_pos_d = walk_pos_q;
    chain_read_d = chain_read_q;
    hrd_d = hrd_q;
    hrd_d.len = hrd_len_q;
    issue_read_d = issue_read_q;
    issue_num_d = issue_num_q;
    issue_seg_end_d = issue_seg_end_q;
    issue_mask_d = issue_mask_q;
    issue_hold_o = 1'b0;
    walk_busy = 1'b0;

    case (walk_state_q)
      W_IDLE: begin
        if (walk_q != tail_i) begin
          walk_busy = 1'b1;
          if (walk_sgl_i && !walk_stop && next_seg_ok) begin
            walk_pos_d   = '0;
            walk_state_d = W_RUN;
          end else begin
            walk_d = walk_q + 1'b1;
          end
        end
      end

      W_RUN: begin
        if (walk_stop) begin
          walk_busy = 1'b1;
          walk_d = walk_q + 1'b1;
          walk_state_d = W_IDLE;
        end else if (run_can_issue) begin
          walk_busy = 1'b1;
          issue_hold_o = 1'b1;
          hrd_d.addr = seg_addr_q;
          hrd_d.len = blen_t'((10'(seg_addr_q[4:0]) + run_bytes - 1'b1) >> 5);
          hrd_d.ctx = rctx_t'((1 << SGL_CTX_BIT) | int'(read_free_idx));
          issue_read_d = read_free_idx;
          issue_num_d = run_num;
          issue_seg_end_d = ((SEG_W - 4)'(run_num) == run_seg_descs);
          issue_mask_d = run_mask;
          walk_state_d = W_ISSUE;
        end else if (run_ready) begin
          walk_busy = 1'b1;
        end
      end

      W_ISSUE: begin
        walk_busy = 1'b1;
        issue_hold_o = 1'b1;
        if (hrd_ready_i) begin
          walk_pos_d   = walk_pos_q + sgl_pos_t'(issue_num_q);
          seg_addr_d   = seg_addr_q + (HADDR_W'(issue_num_q) << 4);
          seg_left_d   = seg_left_q - (SEG_W'(issue_num_q) << 4);
          chain_read_d = issue_read_q;
          if (!issue_seg_end_q) begin
            walk_state_d = W_RUN;
          end else if (seg_last_q) begin
            walk_d = walk_q + 1'b1;
            walk_state_d = W_IDLE;
          end else begin
            walk_state_d = W_CHAIN;
          end
        end
      end

      W_CHAIN: begin
        if (walk_stop) begin
          walk_busy = 1'b1;
          walk_d = walk_q + 1'b1;
          walk_state_d = W_IDLE;
        end else if (!read_valid[chain_read_q]) begin
          walk_busy = 1'b1;
          if (!chain_bad_q && next_seg_ok) begin
            walk_state_d = W_RUN;
          end else begin
            walk_d = walk_q + 1'b1;
            walk_state_d = W_IDLE;
          end
        end
      end

      default: walk_state_d = W_IDLE;
    endcase

    // A new segment comes from SGL1 or from the end of the last one
    if ((walk_state_q == W_IDLE || walk_state_q == W_CHAIN) && walk_state_d == W_RUN) begin
      seg_addr_d = next_seg.addr;
      seg_left_d = next_seg.len;
      seg_last_d = (next_seg.kind == SGL_LAST_SEGMENT);
    end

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
      taken_q <= 1'b0;
      halt_q <= '0;
      hrd_len_q <= '0;
    end else if (clr_i) begin
      walk_state_q <= W_IDLE;
      walk_q <= '0;
      chain_read_q <= '0;
      taken_q <= 1'b0;
      halt_q <= '0;
      hrd_len_q <= '0;
    end else begin
      walk_state_q <= walk_state_d;
      walk_q <= walk_d;
      chain_read_q <= chain_read_d;
      taken_q <= read_issue;
      halt_q <= halt_d;
      hrd_len_q <= hrd_d.len;
    end
  end

  always_ff @(posedge clk_i) begin
    seg_addr_q <= seg_addr_d;
    seg_left_q <= seg_left_d;
    seg_last_q <= seg_last_d;
    walk_pos_q <= walk_pos_d;
    hrd_q <= hrd_d;
    issue_read_q <= issue_read_d;
    issue_num_q <= issue_num_d;
    issue_seg_end_q <= issue_seg_end_d;
    issue_mask_q <= issue_mask_d;
  end

  always_comb begin
    halt_d = halt_q;
    if (emit_halt_i) begin
      halt_d[h] = 1'b1;
    end
    if (release_i) begin
      halt_d[h] = 1'b0;
    end
  end

  assign hrd_valid_o = (walk_state_q == W_ISSUE);
  assign hrd_o = '{addr: hrd_q.addr, len: hrd_len_q, ctx: hrd_q.ctx};

  // ------------------------------------------------------------------
  // Segment beats
  // ------------------------------------------------------------------
  logic beat_valid;
  data_t beat_data;
  sgl_read_t beat_read;
  logic beat_last;
  logic beat_bad;
  logic [3:0] beat_num;

  tn_prp_rtab #(
      .READS(SGL_READS)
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
      .beat_valid_o(beat_valid),
      .beat_data_o (beat_data),
      .beat_read_o (beat_read),
      .beat_last_o (beat_last),
      .beat_bad_o  (beat_bad),
      .beat_num_o  (beat_num)
  );

  // Lane to bank mapping. The two descriptors of a beat are consecutive,
  // so they always fall in different banks.
  ctx_idx_t b2_ctx;
  num_t b2_num;
  logic b2_done;
  logic b2_bad;
  logic [1:0] bank_we;
  sgl_addr_t [1:0] bank_waddr;
  sgl_desc_t [1:0] bank_wdata;
  logic chain_hit;
  sgl_desc_t chain_word;

  always_comb begin
    b2_ctx = read_ctx_q[beat_read];
    b2_num = read_num_q[beat_read];
    b2_done = beat_valid && beat_last;
    b2_bad = read_bad_q[beat_read] || beat_bad;
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    chain_hit = 1'b0;
    chain_word = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic signed [NUM_W+1:0] index;
      sgl_slot_t slot;
      logic bank;
      sgl_desc_t desc;
      index = $signed((NUM_W + 2)'({beat_num, 1'b0})) + $signed((NUM_W + 2)'(lane)) -
          $signed((NUM_W + 2)'(read_lane_q[beat_read]));
      slot = read_slot_q[beat_read] + sgl_slot_t'(index);
      bank = slot[0];
      desc = sgl_desc_t'(beat_data[lane*DESC_W+:DESC_W]);
      desc.seg_end = read_seg_end_q[beat_read] && (index == $signed((NUM_W + 2)'(b2_num) - 1'b1));
      desc.in_last = read_in_last_q[beat_read];
      bank_waddr[bank] = {b2_ctx, slot[SGL_WIN_W-1:1]};
      bank_wdata[bank] = desc;
      if (beat_valid && index >= 0 && index < $signed((NUM_W + 2)'(b2_num))) begin
        bank_we[bank] = 1'b1;
        if (desc.seg_end && !desc.in_last && beat_read == chain_read_q) begin
          chain_hit  = 1'b1;
          chain_word = desc;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chain_hit) begin
      chain_desc_q <= chain_word;
    end
    if (b2_done && beat_read == chain_read_q) begin
      chain_bad_q <= b2_bad;
    end
  end

  // A read is bad once any of its beats is
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bad_q <= '0;
    end else if (clr_i) begin
      read_bad_q <= '0;
    end else begin
      if (read_issue) begin
        read_bad_q[issue_read_q] <= 1'b0;
      end
      if (beat_valid && beat_bad) begin
        read_bad_q[beat_read] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      read_ctx_q[issue_read_q] <= w;
      read_slot_q[issue_read_q] <= walk_pos_q[SGL_WIN_W-1:0];
      read_lane_q[issue_read_q] <= seg_addr_q[4];
      read_num_q[issue_read_q] <= issue_num_q;
      read_seg_end_q[issue_read_q] <= issue_seg_end_q;
      read_in_last_q[issue_read_q] <= seg_last_q;
      read_mask_q[issue_read_q] <= issue_mask_q;
    end
  end

  // ------------------------------------------------------------------
  // Descriptor valid and fault bits
  // ------------------------------------------------------------------
  logic [SGL_WIN-1:0] valid_q[PRP_CTXS], valid_d[PRP_CTXS];
  logic [SGL_WIN-1:0] fault_q[PRP_CTXS], fault_d[PRP_CTXS];

  always_comb begin
    for (int unsigned c = 0; c < PRP_CTXS; c++) begin
      valid_d[c] = valid_q[c];
      fault_d[c] = fault_q[c];
    end

    // A read's descriptors show up together, at fault if any beat failed
    if (b2_done) begin
      valid_d[b2_ctx] = valid_q[b2_ctx] | read_mask_q[beat_read];
      if (b2_bad) begin
        fault_d[b2_ctx] = fault_q[b2_ctx] | read_mask_q[beat_read];
      end
    end

    if (emit_clear_i) begin
      valid_d[h][emit_clear_slot_i] = 1'b0;
      fault_d[h][emit_clear_slot_i] = 1'b0;
    end

    if (release_i) begin
      valid_d[h] = '0;
      fault_d[h] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < PRP_CTXS; c++) begin
        valid_q[c] <= '0;
        fault_q[c] <= '0;
      end
    end else if (clr_i) begin
      for (int unsigned c = 0; c < PRP_CTXS; c++) begin
        valid_q[c] <= '0;
        fault_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < PRP_CTXS; c++) begin
        valid_q[c] <= valid_d[c];
        fault_q[c] <= fault_d[c];
      end
    end
  end

  assign head_valid_o = valid_q[h];
  assign head_fault_o = fault_q[h];

  // ------------------------------------------------------------------
  // Descriptor buffer
  // ------------------------------------------------------------------
  // Bank 0 holds even slots and bank 1 odd ones. A pair read starting at an
  // odd slot takes bank 0 from the next row.
  sgl_addr_t [1:0] bank_raddr;
  sgl_desc_t [1:0] bank_rdata;
  logic rd_odd_q;

  assign bank_raddr[1] = {h, emit_rslot_i[SGL_WIN_W-1:1]};
  assign bank_raddr[0] = {h, emit_rslot_i[SGL_WIN_W-1:1] + SGL_ROW_W'(emit_rslot_i[0])};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    tn_ram_1r1w #(
        .DEPTH(SGL_BANK_DEPTH),
        .WIDTH(DESC_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .ret_i  (ret_i),
        .we_i   (bank_we[b] && !ret_i),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (emit_re_i && !ret_i),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    if (emit_re_i) begin
      rd_odd_q <= emit_rslot_i[0];
    end
  end

  assign emit_pair_o[0] = rd_odd_q ? bank_rdata[1] : bank_rdata[0];
  assign emit_pair_o[1] = rd_odd_q ? bank_rdata[0] : bank_rdata[1];

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign walk_o = w;
  assign busy_o = walk_busy || beat_valid;
  assign idle_o = (read_valid == '0) && !beat_valid;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(HrdStable, hrd_valid_o, hrd_ready_i, hrd_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(SegmentReadIn512, hrd_valid_o,
                  (10'(hrd_o.addr[8:0]) + (10'(issue_num_q) << 4)) <= 10'(HOST_RD_MAX_BYTES),
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(SegmentReadAligned, hrd_valid_o, hrd_o.addr[3:0] == '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SegmentReadFitsWindow, walk_state_q == W_ISSUE, issue_num_q <= num_t'(run_room),
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(WindowInRange, walk_state_q != W_IDLE, run_room <= sgl_pos_t'(SGL_WIN), clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(OneWalkerIssues, hrd_valid_o, !list_issue_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(FilledSlotIsFree, b2_done, (valid_q[b2_ctx] & read_mask_q[beat_read]) == '0,
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReleasedNotReading, release_i, !ctx_reading_o[h], clk_i, rst_ni)
  `TN_ASSERT_IMPL(EmitterReadsFilledSlot, emit_re_i, valid_q[h][emit_rslot_i], clk_i, rst_ni)
  `TN_ASSERT_IMPL(WalkerLeftHead, release_i && walk_q == head_i, walk_state_q != W_ISSUE, clk_i,
                  rst_ni)
  `TN_ASSERT(WalkerInRing, (walk_q - head_i) <= (tail_i - head_i), clk_i, rst_ni)

  // Coverage
  `TN_COVER(SglBeatFillsBothBanks, bank_we == 2'b11, clk_i, rst_ni)
  `TN_COVER(SglChainFollowed, chain_hit, clk_i, rst_ni)
  `TN_COVER(SglSegmentReadFailed, b2_done && b2_bad, clk_i, rst_ni)

endmodule
