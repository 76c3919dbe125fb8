// CQ table pipeline
//
// Every change to a CQ is one operation through a read, merge, modify and
// write pipeline, one operation a cycle, forwarded like the SQ pipeline. The
// full check and the tail advance of a post are one operation, and so are a
// head doorbell and the clearing of the waiting bit. Beside the table we keep
// each CQ's free entries and commands in flight in flops for the reserve
// limit in the SQ pipeline.
module tn_qtab_cq
  import tn_pkg::*;
  import tn_qtab_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic ret_i,

    // Operation sources
    input  logic                 load_valid_i,
    output logic                 load_ready_o,
    input  base_t                adm_base_i,
    input  qptr_t                adm_size_i,
    input  logic                 db_valid_i,
    output logic                 db_ready_o,
    input  qid_t                 db_qid_i,
    input  qptr_t                db_value_i,
    input  logic                 post_valid_i,
    output logic                 post_ready_o,
    input  qid_t                 post_cqid_i,
    input  logic                 create_valid_i,
    output logic                 create_ready_o,
    // The SQ and the CQ pipeline each use only their own creation fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  qop_req_t             create_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 rb_valid_i,
    output logic                 rb_ready_o,
    input  logic                 rb_write_i,
    input  logic     [RB_AW-1:0] rb_addr_i,
    input  logic     [     31:0] rb_wdata_i,

    // Entries reserved by the SQ pipeline
    input logic   take_valid_i,
    input qidx_t  take_cqidx_i,
    input count_t take_count_i,

    output logic       done_valid_o,
    output cq_op_e     done_op_o,
    output op_args_t   done_args_o,
    output cq_result_t done_result_o,

    output logic      [NUM_Q-1:0] exists_o,
    output logic      [NUM_Q-1:0] waiting_o,
    output free_t     [NUM_Q-1:0] free_o,
    output inflight_t [NUM_Q-1:0] inflight_o,
    output logic                  unblock_o,
    output qidx_t                 unblock_cq_o,
    output logic                  busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned WORD_W = $bits(cq_word_t);

  function automatic logic qid_bad(qid_t qid);
    return 32'(qid) >= NUM_Q;
  endfunction

  function automatic qidx_t qid_index(qid_t qid);
    return qid_bad(qid) ? '0 : qidx_t'(qid);
  endfunction

  logic      [NUM_Q-1:0] exists_q;
  logic      [NUM_Q-1:0] waiting_q;
  free_t     [NUM_Q-1:0] free_q;
  inflight_t [NUM_Q-1:0] inflight_q;

  logic p1_valid_q, p2_valid_q, p3_valid_q, p4_valid_q;
  cq_op_e p1_op_q, p2_op_q, p3_op_q;
  op_args_t p1_args_q, p2_args_q, p3_args_q;
  cq_entry_t p2_entry_q, p3_entry_q, p4_entry_q;
  qidx_t p4_qidx_q;
  cq_result_t p3_result_q;
  logic p3_dirty_q;

  // ------------------------------------------------------------------
  // Stage 0: pick an operation and read the table
  // ------------------------------------------------------------------
  logic sel_valid;
  cq_op_e sel_op;
  op_args_t sel_args;

  function automatic op_args_t mk_args(qid_t qid, qptr_t value);
    op_args_t args;
    args.bad   = qid_bad(qid);
    args.qidx  = qid_index(qid);
    args.qid   = qid;
    args.value = value;
    args.count = '0;
    args.fidx  = '0;
    return args;
  endfunction

  // Doorbells go ahead of posts so that a stream of posts can't hold back
  // the head update that frees the CQ.
  always_comb begin
    sel_valid      = 1'b0;
    sel_op         = CQ_OP_DB;
    sel_args       = '0;
    load_ready_o   = 1'b0;
    db_ready_o     = 1'b0;
    post_ready_o   = 1'b0;
    create_ready_o = 1'b0;
    rb_ready_o     = 1'b0;

    if (ret_i) begin
      sel_valid = 1'b0;
    end else if (load_valid_i) begin
      sel_valid    = 1'b1;
      sel_op       = CQ_OP_LOAD;
      sel_args     = mk_args('0, '0);
      load_ready_o = 1'b1;
    end else if (db_valid_i) begin
      sel_valid  = 1'b1;
      sel_op     = CQ_OP_DB;
      sel_args   = mk_args(db_qid_i, db_value_i);
      db_ready_o = 1'b1;
    end else if (post_valid_i) begin
      sel_valid    = 1'b1;
      sel_op       = CQ_OP_POST;
      sel_args     = mk_args(post_cqid_i, '0);
      post_ready_o = 1'b1;
    end else if (create_valid_i) begin
      sel_valid      = 1'b1;
      sel_op         = CQ_OP_CREATE;
      sel_args       = mk_args(create_i.qid, '0);
      create_ready_o = 1'b1;
    end else if (rb_valid_i) begin
      sel_valid    = 1'b1;
      sel_op       = CQ_OP_RB;
      sel_args     = mk_args(rb_qid(rb_addr_i), '0);
      sel_args.bad = sel_args.bad || !rb_in_window(rb_addr_i);
      rb_ready_o   = 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Table RAM
  // ------------------------------------------------------------------
  logic [WORD_W-1:0] ram_rdata_raw;

  tn_ram_1r1w #(
      .DEPTH(NUM_Q),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (p3_valid_q && p3_dirty_q && !ret_i),
      .waddr_i(p3_args_q.qidx),
      .wdata_i(p3_entry_q.word),
      .re_i   (sel_valid),
      .raddr_i(sel_args.qidx),
      .rdata_o(ram_rdata_raw)
  );

  // ------------------------------------------------------------------
  // Stage 1: newest entry
  // ------------------------------------------------------------------
  cq_entry_t p1_entry;

  always_comb begin
    p1_entry.exists  = exists_q[p1_args_q.qidx];
    p1_entry.waiting = waiting_q[p1_args_q.qidx];
    p1_entry.word    = cq_word_t'(ram_rdata_raw);
    if (p3_valid_q && (p3_args_q.qidx == p1_args_q.qidx)) begin
      p1_entry = p3_entry_q;
    end else if (p4_valid_q && (p4_qidx_q == p1_args_q.qidx)) begin
      p1_entry = p4_entry_q;
    end
  end

  // ------------------------------------------------------------------
  // Stage 2: modify
  // ------------------------------------------------------------------
  cq_entry_t p2_entry, p2_new;
  cq_result_t p2_result;
  logic p2_dirty;
  logic p2_exists;
  qptr_t p2_tail_next;
  logic p2_tail_wraps;
  logic p2_in_window;
  qptr_t p2_released;

  always_comb begin
    p2_entry = p2_entry_q;
    if (p3_valid_q && (p3_args_q.qidx == p2_args_q.qidx)) begin
      p2_entry = p3_entry_q;
    end
  end

  function automatic logic [31:0] rb_read(cq_entry_t entry, logic [2:0] field, inflight_t inflight);
    logic [31:0] data;
    case (field)
      RB_BASE_LO: data = {entry.word.base[19:0], 12'h000};
      RB_BASE_HI: data = entry.word.base[BASE_W-1:20];
      RB_SIZE: data = {16'h0000, entry.word.size};
      RB_CFG: data = {15'h0000, entry.exists, 7'h00, entry.word.ien, entry.word.vector};
      RB_CQ_HEAD: data = {16'h0000, entry.word.head};
      RB_CQ_TAIL: data = {16'h0000, entry.word.tail};
      RB_CQ_PHASE: data = {30'h0, entry.waiting, entry.word.phase};
      default: data = {{(32 - INFLIGHT_W) {1'b0}}, inflight};
    endcase
    return data;
  endfunction

  function automatic cq_entry_t fresh_queue(cq_entry_t entry);
    cq_entry_t created;
    created = entry;
    created.exists = 1'b1;
    created.waiting = 1'b0;
    created.word.tail = '0;
    created.word.head = '0;
    created.word.phase = 1'b1;
    return created;
  endfunction

  always_comb begin
    p2_new = p2_entry;
    p2_result = '0;
    p2_dirty = 1'b0;
    p2_exists = p2_entry.exists && !p2_args_q.bad;

    p2_tail_wraps = (p2_entry.word.tail == p2_entry.word.size);
    p2_tail_next = p2_tail_wraps ? '0 : p2_entry.word.tail + 1'b1;

    // A new head must lie between the old head and the tail, wrap included
    if (p2_entry.word.head <= p2_entry.word.tail) begin
      p2_in_window = (p2_args_q.value >= p2_entry.word.head)
          && (p2_args_q.value <= p2_entry.word.tail);
    end else begin
      p2_in_window = (p2_args_q.value >= p2_entry.word.head)
          || (p2_args_q.value <= p2_entry.word.tail);
    end
    p2_released = (p2_args_q.value >= p2_entry.word.head) ?
        p2_args_q.value - p2_entry.word.head :
        p2_args_q.value + p2_entry.word.size + 1'b1 - p2_entry.word.head;

    case (p2_op_q)
      CQ_OP_DB: begin
        if (!p2_exists) begin
          p2_result.dberr  = 1'b1;
          p2_result.reason = DBERR_NO_QUEUE;
        end else if (p2_args_q.value > p2_entry.word.size) begin
          p2_result.dberr  = 1'b1;
          p2_result.reason = DBERR_RANGE;
        end else if (!p2_in_window) begin
          p2_result.dberr  = 1'b1;
          p2_result.reason = DBERR_CQ_HEAD;
        end else begin
          p2_new.word.head = p2_args_q.value;
          p2_new.waiting = 1'b0;
          p2_result.drain = p2_entry.waiting;
          p2_result.released = p2_released;
          p2_dirty = 1'b1;
        end
      end

      CQ_OP_POST: begin
        if (p2_exists) begin
          if (p2_tail_next == p2_entry.word.head) begin
            p2_new.waiting = 1'b1;
          end else begin
            p2_result.ok = 1'b1;
            p2_result.addr = {
              p2_entry.word.base + base_t'(p2_entry.word.tail[QPTR_W-1:8]),
              p2_entry.word.tail[7:0],
              4'h0
            };
            p2_result.phase = p2_entry.word.phase;
            p2_result.vector = p2_entry.word.vector;
            p2_result.ien = p2_entry.word.ien;
            p2_new.word.tail = p2_tail_next;
            p2_new.word.phase = p2_entry.word.phase ^ p2_tail_wraps;
          end
          p2_dirty = 1'b1;
        end
      end

      CQ_OP_CREATE: begin
        if (p2_args_q.bad || p2_entry.exists || (p2_args_q.qid == '0)) begin
          p2_result.status = mk_status(SCT_CMD_SPEC, SC_INVALID_QID, 1'b1);
        end else begin
          p2_result.status = STATUS_OK;
          p2_new = fresh_queue(p2_entry);
          p2_new.word.base = create_i.base[HADDR_W-1:PAGE_SHIFT];
          p2_new.word.size = create_i.size;
          p2_new.word.vector = create_i.vector;
          p2_new.word.ien = create_i.ien;
          p2_dirty = 1'b1;
        end
      end

      CQ_OP_LOAD: begin
        p2_new = fresh_queue(p2_entry);
        p2_new.word.base = adm_base_i;
        p2_new.word.size = adm_size_i;
        p2_new.word.vector = '0;
        p2_new.word.ien = 1'b1;
        p2_dirty = 1'b1;
      end

      CQ_OP_RB: begin
        if (p2_args_q.bad) begin
          p2_result.rb_err = 1'b1;
        end else if (!rb_write_i) begin
          p2_result.rdata = rb_read(p2_entry, rb_field(rb_addr_i), inflight_q[p2_args_q.qidx]);
        end else if (rb_field(rb_addr_i) <= RB_CFG && p2_entry.exists) begin
          if ((rb_field(rb_addr_i) == RB_CFG) && !rb_wdata_i[RB_EXISTS_BIT]) begin
            p2_new.exists = 1'b0;
            p2_dirty = 1'b1;
          end else begin
            p2_result.rb_err = 1'b1;
          end
        end else begin
          case (rb_field(
              rb_addr_i
          ))
            RB_BASE_LO: p2_new.word.base[19:0] = rb_wdata_i[31:12];
            RB_BASE_HI: p2_new.word.base[BASE_W-1:20] = rb_wdata_i;
            RB_SIZE: p2_new.word.size = rb_wdata_i[QPTR_W-1:0];
            RB_CFG: begin
              if (rb_wdata_i[RB_EXISTS_BIT]) begin
                p2_new = fresh_queue(p2_entry);
              end
              p2_new.word.vector = rb_wdata_i[7:0];
              p2_new.word.ien = rb_wdata_i[8];
            end
            default: ;
          endcase
          p2_dirty = (rb_field(rb_addr_i) <= RB_CFG);
        end
      end
      default: ;
    endcase
  end

  // ------------------------------------------------------------------
  // Pipeline registers
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else if (clr_i) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= sel_valid;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p4_valid_q || p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid) begin
      p1_op_q   <= sel_op;
      p1_args_q <= sel_args;
    end
    if (p1_valid_q) begin
      p2_op_q    <= p1_op_q;
      p2_args_q  <= p1_args_q;
      p2_entry_q <= p1_entry;
    end
    if (p2_valid_q) begin
      p3_op_q     <= p2_op_q;
      p3_args_q   <= p2_args_q;
      p3_entry_q  <= p2_new;
      p3_result_q <= p2_result;
      p3_dirty_q  <= p2_dirty;
    end
    if (p3_valid_q) begin
      p4_qidx_q  <= p3_args_q.qidx;
      p4_entry_q <= p3_entry_q;
    end
  end

  // ------------------------------------------------------------------
  // Stage 3: per-CQ flops
  // ------------------------------------------------------------------
  logic p3_write, p3_head_moved, p3_posted, p3_created;
  qidx_t p3_qidx;
  inflight_t take_inflight;

  assign p3_qidx = p3_args_q.qidx;
  assign p3_write = p3_valid_q && p3_dirty_q;
  assign p3_head_moved = p3_write && (p3_op_q == CQ_OP_DB);
  assign p3_posted = p3_write && (p3_op_q == CQ_OP_POST) && p3_result_q.ok;
  assign p3_created = p3_write && (p3_op_q inside {CQ_OP_CREATE, CQ_OP_LOAD, CQ_OP_RB})
      && p3_entry_q.exists;

  // A post and a reserve on one CQ in one cycle are merged in one update
  assign take_inflight = inflight_q[take_cqidx_i] + inflight_t'(take_count_i)
      - inflight_t'(p3_posted && (p3_qidx == take_cqidx_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exists_q   <= '0;
      waiting_q  <= '0;
      free_q     <= '0;
      inflight_q <= '0;
    end else if (clr_i) begin
      exists_q   <= '0;
      waiting_q  <= '0;
      free_q     <= '0;
      inflight_q <= '0;
    end else begin
      if (p3_write) begin
        exists_q[p3_qidx]  <= p3_entry_q.exists;
        waiting_q[p3_qidx] <= p3_entry_q.waiting;
      end

      if (p3_head_moved) begin
        free_q[p3_qidx] <= free_q[p3_qidx] + p3_result_q.released;
      end else if (p3_posted) begin
        free_q[p3_qidx] <= free_q[p3_qidx] - 1'b1;
      end else if (p3_created) begin
        free_q[p3_qidx] <= p3_entry_q.word.size;
      end

      if (p3_posted) begin
        inflight_q[p3_qidx] <= inflight_q[p3_qidx] - 1'b1;
      end
      if (take_valid_i) begin
        inflight_q[take_cqidx_i] <= take_inflight;
      end
      if (p3_created) begin
        inflight_q[p3_qidx] <= '0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------
  assign done_valid_o = p3_valid_q;
  assign done_op_o = p3_op_q;
  assign done_args_o = p3_args_q;
  assign done_result_o = p3_result_q;

  assign exists_o = exists_q;
  assign waiting_o = waiting_q;
  assign free_o = free_q;
  assign inflight_o = inflight_q;
  assign unblock_o = p3_head_moved || p3_created;
  assign unblock_cq_o = p3_qidx;
  assign busy_o = p1_valid_q || p2_valid_q || p3_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT(CqPostNeedsInflight,
             !p3_posted || (inflight_q[p3_qidx] != '0) || (take_valid_i && take_cqidx_i == p3_qidx),
             clk_i, rst_ni)
  `TN_ASSERT(
      CqFreeWithinSize,
      !p3_head_moved || ({1'b0, free_q[p3_qidx]} + {1'b0, p3_result_q.released} <= {1'b0, p3_entry_q.word.size}),
      clk_i, rst_ni)
  `TN_ASSERT(CqPostNeedsFree, !p3_posted || (free_q[p3_qidx] != '0), clk_i, rst_ni)
  `TN_ASSERT(
      CqReserveWithinRoom,
      !take_valid_i || (int'(inflight_q[take_cqidx_i]) + int'(take_count_i) <= int'(free_q[take_cqidx_i]) + int'(CQ_SLACK)),
      clk_i, rst_ni)

endmodule
