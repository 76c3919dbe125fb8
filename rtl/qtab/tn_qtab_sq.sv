// SQ table pipeline
//
// Every change to an SQ is one operation through a read, prepare, modify
// and write pipeline, one operation a cycle. Stage 1 takes the newest copy
// of the entry from the two writes the RAM has not yet returned, and stage 2
// takes it again from the write one stage ahead, so back-to-back operations
// on one queue see each other. A reserve is held at the input while stage 1
// holds a reserve or an operation on the same queue, because its limits are
// prepared in stage 1 from the CQ counters. A blocked SQ is released only by
// an event of its own CQ, which we register and compare with every SQ's CQ
// binding in the next cycle.
module tn_qtab_sq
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
    input  logic                 rsv_valid_i,
    output logic                 rsv_ready_o,
    input  rsv_req_t             rsv_i,
    input  logic                 fdone_valid_i,
    output logic                 fdone_ready_o,
    input  fdone_t               fdone_i,
    input  logic                 sqh_valid_i,
    output logic                 sqh_ready_o,
    input  sqh_req_t             sqh_i,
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

    // CQ state for the reserve limit
    input logic      [NUM_Q-1:0] cq_exists_i,
    input logic      [NUM_Q-1:0] cq_blocked_i,
    input free_t     [NUM_Q-1:0] cq_free_i,
    input inflight_t [NUM_Q-1:0] cq_inflight_i,
    input logic      [      1:0] release_i,
    input qidx_t     [      1:0] release_cq_i,
    input logic                  release_all_i,

    input logic grant_set_i,
    input qid_t grant_qid_i,

    output logic   take_valid_o,
    output qidx_t  take_cqidx_o,
    output count_t take_count_o,

    output logic       done_valid_o,
    output sq_op_e     done_op_o,
    output op_args_t   done_args_o,
    output sq_result_t done_result_o,

    output logic  [NUM_Q-1:0] exists_o,
    output logic  [NUM_Q-1:0] ready_o,
    output logic  [NUM_Q-1:0] waiting_o,
    output prio_e [NUM_Q-1:0] prio_o,
    output logic              busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned WORD_W = $bits(sq_word_t);

  function automatic logic qid_bad(qid_t qid);
    return 32'(qid) >= NUM_Q;
  endfunction

  function automatic qidx_t qid_index(qid_t qid);
    return qid_bad(qid) ? '0 : qidx_t'(qid);
  endfunction

  // Per-queue flops
  logic  [NUM_Q-1:0] exists_q;
  logic  [NUM_Q-1:0] nonempty_q;
  logic  [NUM_Q-1:0] granted_q;
  logic  [NUM_Q-1:0] blocked_q;
  prio_e [NUM_Q-1:0] prio_q;
  qidx_t [NUM_Q-1:0] cqidx_q;

  // Stage registers
  logic p1_valid_q, p2_valid_q, p3_valid_q, p4_valid_q;
  sq_op_e p1_op_q, p2_op_q, p3_op_q;
  op_args_t p1_args_q, p2_args_q, p3_args_q;
  qidx_t p1_cqidx_q, p2_cqidx_q;
  sq_entry_t p2_entry_q, p3_entry_q, p4_entry_q;
  qidx_t p4_qidx_q;
  sq_result_t p3_result_q;
  logic p3_dirty_q;

  // Reserve limits prepared in stage 1
  count_t p2_avail_q, p2_wrap_q, p2_page_q, p2_room_q;
  logic p2_wrap_near_q;
  logic p2_room_zero_q, p3_room_zero_q;
  logic p3_unblocked_q;
  qidx_t p3_cqidx_q;
  haddr_t p2_addr_q;

  // ------------------------------------------------------------------
  // CQ events that release blocked SQs
  // ------------------------------------------------------------------
  logic [1:0] release_q;
  qidx_t [1:0] release_cq_q;
  logic release_all_q;
  logic [NUM_Q-1:0] release_sq;

  function automatic logic release_hit(qidx_t cqidx);
    return release_all_q || (release_q[0] && (release_cq_q[0] == cqidx))
        || (release_q[1] && (release_cq_q[1] == cqidx));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      release_all_q <= 1'b0;
    end else if (clr_i) begin
      release_q <= '0;
      release_all_q <= 1'b0;
    end else begin
      release_q <= release_i;
      release_all_q <= release_all_i;
    end
  end

  // The CQ numbers are qualified by the valid bits
  always_ff @(posedge clk_i) begin
    release_cq_q <= release_cq_i;
  end

  for (genvar q = 0; q < NUM_Q; q++) begin : g_release
    assign release_sq[q] = release_hit(cqidx_q[q]);
  end

  // ------------------------------------------------------------------
  // Stage 0: pick an operation and read the table
  // ------------------------------------------------------------------
  logic sel_valid;
  sq_op_e sel_op;
  op_args_t sel_args;
  logic rsv_hazard;
  qidx_t rsv_qidx;

  assign rsv_qidx   = qid_index(rsv_i.qid);
  assign rsv_hazard = p1_valid_q && ((p1_op_q == SQ_OP_RSV) || (p1_args_q.qidx == rsv_qidx));

  function automatic op_args_t mk_args(qid_t qid, qptr_t value, count_t count, fidx_t fidx);
    op_args_t args;
    args.bad   = qid_bad(qid);
    args.qidx  = qid_index(qid);
    args.qid   = qid;
    args.value = value;
    args.count = count;
    args.fidx  = fidx;
    return args;
  endfunction

  always_comb begin
    sel_valid      = 1'b0;
    sel_op         = SQ_OP_DB;
    sel_args       = '0;
    load_ready_o   = 1'b0;
    db_ready_o     = 1'b0;
    rsv_ready_o    = 1'b0;
    fdone_ready_o  = 1'b0;
    sqh_ready_o    = 1'b0;
    create_ready_o = 1'b0;
    rb_ready_o     = 1'b0;

    if (ret_i) begin
      sel_valid = 1'b0;
    end else if (load_valid_i) begin
      sel_valid    = 1'b1;
      sel_op       = SQ_OP_LOAD;
      sel_args     = mk_args('0, '0, '0, '0);
      load_ready_o = 1'b1;
    end else if (db_valid_i) begin
      sel_valid  = 1'b1;
      sel_op     = SQ_OP_DB;
      sel_args   = mk_args(db_qid_i, db_value_i, '0, '0);
      db_ready_o = 1'b1;
    end else if (rsv_valid_i && !rsv_hazard) begin
      sel_valid   = 1'b1;
      sel_op      = SQ_OP_RSV;
      sel_args    = mk_args(rsv_i.qid, '0, rsv_i.max_count, rsv_i.fidx);
      rsv_ready_o = 1'b1;
    end else if (fdone_valid_i) begin
      sel_valid     = 1'b1;
      sel_op        = SQ_OP_FDONE;
      sel_args      = mk_args(fdone_i.qid, '0, fdone_i.count, '0);
      fdone_ready_o = 1'b1;
    end else if (sqh_valid_i) begin
      sel_valid   = 1'b1;
      sel_op      = sqh_i.dec ? SQ_OP_SQH_DEC : SQ_OP_SQH_READ;
      sel_args    = mk_args(sqh_i.sqid, '0, '0, '0);
      sqh_ready_o = 1'b1;
    end else if (create_valid_i) begin
      sel_valid      = 1'b1;
      sel_op         = SQ_OP_CREATE;
      sel_args       = mk_args(create_i.qid, '0, '0, '0);
      create_ready_o = 1'b1;
    end else if (rb_valid_i) begin
      sel_valid    = 1'b1;
      sel_op       = SQ_OP_RB;
      sel_args     = mk_args(rb_qid(rb_addr_i), '0, '0, '0);
      sel_args.bad = sel_args.bad || !rb_in_window(rb_addr_i);
      rb_ready_o   = 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Table RAM
  // ------------------------------------------------------------------
  sq_word_t ram_rdata;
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

  assign ram_rdata = sq_word_t'(ram_rdata_raw);

  // ------------------------------------------------------------------
  // Stage 1: newest entry and reserve limits
  // ------------------------------------------------------------------
  sq_entry_t p1_entry;
  count_t p1_avail, p1_wrap, p1_page, p1_room;
  logic p1_wrap_near, p1_room_zero;
  logic [16:0] p1_tail_minus_head;
  logic [QPTR_W-1:0] p1_to_end;
  logic signed [17:0] p1_room_full;
  base_t p1_page_base;

  always_comb begin
    p1_entry.exists = exists_q[p1_args_q.qidx];
    p1_entry.word   = ram_rdata;
    if (p3_valid_q && (p3_args_q.qidx == p1_args_q.qidx)) begin
      p1_entry = p3_entry_q;
    end else if (p4_valid_q && (p4_qidx_q == p1_args_q.qidx)) begin
      p1_entry = p4_entry_q;
    end
  end

  always_comb begin
    // Entries between the issue head and the tail
    p1_tail_minus_head = {1'b0, p1_entry.word.tail} - {1'b0, p1_entry.word.issue_head};
    p1_avail = p1_tail_minus_head[16] ? count_t'(8) : clip8({1'b0, p1_tail_minus_head[15:0]});

    // Entries before the wrap point
    p1_to_end = p1_entry.word.size - p1_entry.word.issue_head;
    p1_wrap_near = (p1_to_end[QPTR_W-1:3] == '0);
    p1_wrap = p1_wrap_near ? count_t'(p1_to_end[2:0]) + count_t'(1) : count_t'(8);

    // Entries left in the 4 KiB page, 64 entries a page
    p1_page = (p1_entry.word.issue_head[5:3] == 3'b111) ?
        count_t'(8) - count_t'(p1_entry.word.issue_head[2:0]) : count_t'(8);

    // CQ room: free entries plus the slack, less the commands in flight
    p1_room_full = $signed({2'b00, cq_free_i[p1_cqidx_q]}) + 18'sd7 -
        $signed({{(18 - INFLIGHT_W) {1'b0}}, cq_inflight_i[p1_cqidx_q]});
    p1_room_zero = cq_blocked_i[p1_cqidx_q] || (p1_room_full <= 18'sd0);
    p1_room = p1_room_zero ? '0 : clip8(p1_room_full[16:0]);

    p1_page_base = p1_entry.word.base + base_t'(p1_entry.word.issue_head[QPTR_W-1:6]);
  end

  // ------------------------------------------------------------------
  // Stage 2: modify
  // ------------------------------------------------------------------
  sq_entry_t p2_entry, p2_new;
  sq_result_t p2_result;
  logic p2_dirty;
  logic p2_exists;
  count_t p2_count;
  logic [16:0] p2_head_sum;

  always_comb begin
    p2_entry = p2_entry_q;
    if (p3_valid_q && (p3_args_q.qidx == p2_args_q.qidx)) begin
      p2_entry = p3_entry_q;
    end
  end

  function automatic logic [31:0] rb_read(sq_entry_t entry, logic [2:0] field);
    logic [31:0] data;
    case (field)
      RB_BASE_LO: data = {entry.word.base[19:0], 12'h000};
      RB_BASE_HI: data = entry.word.base[BASE_W-1:20];
      RB_SIZE: data = {16'h0000, entry.word.size};
      RB_CFG: data = {15'h0000, entry.exists, 6'h00, entry.word.prio, entry.word.cqid};
      RB_SQ_TAIL: data = {16'h0000, entry.word.tail};
      RB_SQ_ISSUE_HEAD: data = {16'h0000, entry.word.issue_head};
      RB_SQ_HEAD: data = {16'h0000, entry.word.head};
      default: data = {{(32 - OUTSTANDING_W) {1'b0}}, entry.word.outstanding};
    endcase
    return data;
  endfunction

  function automatic sq_entry_t fresh_queue(sq_entry_t entry);
    sq_entry_t created;
    created = entry;
    created.exists = 1'b1;
    created.word.tail = '0;
    created.word.issue_head = '0;
    created.word.head = '0;
    created.word.outstanding = '0;
    return created;
  endfunction

  always_comb begin
    p2_new = p2_entry;
    p2_result = '0;
    p2_dirty = 1'b0;
    p2_exists = p2_entry.exists && !p2_args_q.bad;
    p2_count = '0;
    p2_head_sum = {1'b0, p2_entry.word.head} + 17'(p2_args_q.count);

    case (p2_op_q)
      SQ_OP_DB: begin
        if (!p2_exists) begin
          p2_result.dberr  = 1'b1;
          p2_result.reason = DBERR_NO_QUEUE;
        end else if (p2_args_q.value > p2_entry.word.size) begin
          p2_result.dberr  = 1'b1;
          p2_result.reason = DBERR_RANGE;
        end else begin
          p2_new.word.tail = p2_args_q.value;
          p2_dirty = 1'b1;
        end
      end

      SQ_OP_RSV: begin
        if (p2_exists) begin
          p2_count = min_count(
            min_count(
              min_count(p2_args_q.count, p2_avail_q), min_count(p2_wrap_q, p2_page_q)
            ),
            p2_room_q
          );
        end
        p2_result.count = p2_count;
        p2_result.head  = p2_entry.word.issue_head;
        p2_result.addr  = p2_addr_q;
        p2_result.cqid  = p2_entry.word.cqid;
        if (p2_count != '0) begin
          p2_new.word.issue_head = (p2_wrap_near_q && (p2_count == p2_wrap_q)) ? '0 :
              p2_entry.word.issue_head + qptr_t'(p2_count);
          p2_new.word.outstanding = p2_entry.word.outstanding + OUTSTANDING_W'(p2_count);
          p2_dirty = 1'b1;
        end
      end

      SQ_OP_FDONE: begin
        if (!p2_args_q.bad) begin
          p2_new.word.head = (p2_head_sum > {1'b0, p2_entry.word.size}) ?
              qptr_t'(p2_head_sum - {1'b0, p2_entry.word.size} - 17'd1) : p2_head_sum[QPTR_W-1:0];
          p2_dirty = 1'b1;
        end
      end

      SQ_OP_SQH_READ: begin
        p2_result.head = p2_entry.word.head;
      end

      SQ_OP_SQH_DEC: begin
        p2_result.head = p2_entry.word.head;
        if (!p2_args_q.bad && (p2_entry.word.outstanding != '0)) begin
          p2_new.word.outstanding = p2_entry.word.outstanding - 1'b1;
          p2_dirty = 1'b1;
        end
      end

      SQ_OP_CREATE: begin
        if (p2_args_q.bad || p2_entry.exists || (p2_args_q.qid == '0)) begin
          p2_result.status = mk_status(SCT_CMD_SPEC, SC_INVALID_QID, 1'b1);
        end else if ((create_i.cqid == '0) || qid_bad(
                create_i.cqid
            ) || !cq_exists_i[qid_index(
                create_i.cqid
            )]) begin
          p2_result.status = mk_status(SCT_CMD_SPEC, SC_CQ_INVALID, 1'b1);
        end else begin
          p2_result.status = STATUS_OK;
          p2_new = fresh_queue(p2_entry);
          p2_new.word.base = create_i.base[HADDR_W-1:PAGE_SHIFT];
          p2_new.word.size = create_i.size;
          p2_new.word.cqid = create_i.cqid;
          p2_new.word.prio = create_i.prio;
          p2_dirty = 1'b1;
        end
      end

      SQ_OP_LOAD: begin
        p2_new = fresh_queue(p2_entry);
        p2_new.word.base = adm_base_i;
        p2_new.word.size = adm_size_i;
        p2_new.word.cqid = '0;
        p2_new.word.prio = PRIO_URGENT;
        p2_dirty = 1'b1;
      end

      SQ_OP_RB: begin
        // Firmware access, a write to an existing queue may only delete it
        if (p2_args_q.bad) begin
          p2_result.rb_err = 1'b1;
        end else if (!rb_write_i) begin
          p2_result.rdata = rb_read(p2_entry, rb_field(rb_addr_i));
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
              p2_new.word.cqid = rb_wdata_i[7:0];
              p2_new.word.prio = prio_e'(rb_wdata_i[9:8]);
            end
            default: ;
          endcase
          p2_dirty = (rb_field(rb_addr_i) <= RB_CFG);
        end
      end
      default: ;
    endcase
  end

  assign take_valid_o = p2_valid_q && (p2_op_q == SQ_OP_RSV) && (p2_count != '0);
  assign take_cqidx_o = p2_cqidx_q;
  assign take_count_o = p2_count;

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

  // Stage payloads are qualified by the valid bits above
  always_ff @(posedge clk_i) begin
    if (sel_valid) begin
      p1_op_q <= sel_op;
      p1_args_q <= sel_args;
      p1_cqidx_q <= cqidx_q[sel_args.qidx];
    end
    if (p1_valid_q) begin
      p2_op_q <= p1_op_q;
      p2_args_q <= p1_args_q;
      p2_cqidx_q <= p1_cqidx_q;
      p2_entry_q <= p1_entry;
      p2_avail_q <= p1_avail;
      p2_wrap_q <= p1_wrap;
      p2_wrap_near_q <= p1_wrap_near;
      p2_page_q <= p1_page;
      p2_room_q <= p1_room;
      p2_room_zero_q <= p1_room_zero;
      p2_addr_q <= {p1_page_base, p1_entry.word.issue_head[5:0], 6'h00};
    end
    if (p2_valid_q) begin
      p3_op_q <= p2_op_q;
      p3_args_q <= p2_args_q;
      p3_entry_q <= p2_new;
      p3_result_q <= p2_result;
      p3_dirty_q <= p2_dirty;
      p3_room_zero_q <= p2_room_zero_q;
      p3_cqidx_q <= p2_cqidx_q;
      p3_unblocked_q <= release_hit(p2_cqidx_q);
    end
    if (p3_valid_q) begin
      p4_qidx_q  <= p3_args_q.qidx;
      p4_entry_q <= p3_entry_q;
    end
  end

  // ------------------------------------------------------------------
  // Stage 3: write back and per-queue flops
  // ------------------------------------------------------------------
  logic p3_set_blocked;
  logic p3_created;
  logic p3_released;
  logic [NUM_Q-1:0] blocked_d;

  // A release of the reserve's CQ while the reserve was in stage 2 or 3
  // came after its stage 1 read the CQ state, so the SQ is not blocked.
  assign p3_released = p3_unblocked_q || release_hit(p3_cqidx_q);
  assign p3_set_blocked = p3_valid_q && (p3_op_q == SQ_OP_RSV) && p3_room_zero_q && !p3_released
      && (p3_result_q.count == '0);
  assign p3_created = p3_valid_q && p3_dirty_q && (p3_op_q inside {SQ_OP_CREATE, SQ_OP_LOAD, SQ_OP_RB});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exists_q   <= '0;
      nonempty_q <= '0;
      granted_q  <= '0;
      blocked_q  <= '0;
      prio_q     <= '{default: PRIO_URGENT};
      cqidx_q    <= '0;
    end else if (clr_i) begin
      exists_q   <= '0;
      nonempty_q <= '0;
      granted_q  <= '0;
      blocked_q  <= '0;
      prio_q     <= '{default: PRIO_URGENT};
      cqidx_q    <= '0;
    end else begin
      blocked_q <= blocked_d;

      if (grant_set_i && !qid_bad(grant_qid_i)) begin
        granted_q[qid_index(grant_qid_i)] <= 1'b1;
      end
      if (p3_valid_q && (p3_op_q == SQ_OP_RSV)) begin
        granted_q[p3_args_q.qidx] <= 1'b0;
      end

      if (p3_valid_q && p3_dirty_q) begin
        exists_q[p3_args_q.qidx] <= p3_entry_q.exists;
        nonempty_q[p3_args_q.qidx] <= p3_entry_q.exists
            && (p3_entry_q.word.tail != p3_entry_q.word.issue_head);
        prio_q[p3_args_q.qidx] <= p3_entry_q.word.prio;
        cqidx_q[p3_args_q.qidx] <= p3_entry_q.exists ? qid_index(p3_entry_q.word.cqid) : '0;
      end
    end
  end

  // Released SQs retry their reserve
  always_comb begin
    blocked_d = blocked_q & ~release_sq;
    if (p3_set_blocked) begin
      blocked_d[p3_args_q.qidx] = 1'b1;
    end
    if (p3_created) begin
      blocked_d[p3_args_q.qidx] = 1'b0;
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
  assign ready_o = exists_q & nonempty_q & ~granted_q & ~blocked_q;
  assign waiting_o = exists_q & nonempty_q & granted_q & ~blocked_q;
  assign prio_o = prio_q;
  assign busy_o = p1_valid_q || p2_valid_q || p3_valid_q || (|release_q) || release_all_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT(
      SqReserveOwnCq,
      !(p3_valid_q && p3_op_q == SQ_OP_RSV && exists_q[p3_args_q.qidx] && !p3_args_q.bad) || (p3_cqidx_q == cqidx_q[p3_args_q.qidx]),
      clk_i, rst_ni)
  `TN_ASSERT(SqOneReserveInStage1,
             !(sel_valid && sel_op == SQ_OP_RSV && p1_valid_q && p1_op_q == SQ_OP_RSV), clk_i,
             rst_ni)
  `TN_ASSERT(SqReserveWithinGrant,
             !(p2_valid_q && p2_op_q == SQ_OP_RSV) || (p2_count <= p2_args_q.count), clk_i, rst_ni)
  `TN_ASSERT(SqReserveNeedsGrant,
             !(p3_valid_q && p3_op_q == SQ_OP_RSV && !p3_args_q.bad) || granted_q[p3_args_q.qidx],
             clk_i, rst_ni)
  `TN_ASSERT(SqNoDoubleGrant, !(grant_set_i && !qid_bad(grant_qid_i) && granted_q[qid_index(
             grant_qid_i)]), clk_i, rst_ni)
  `TN_ASSERT(
      SqOutstandingNoWrap,
      !(p2_valid_q && p2_op_q == SQ_OP_RSV && p2_count != '0) || (32'(p2_entry.word.outstanding) + 32'(p2_count) < (32'd1 << OUTSTANDING_W)),
      clk_i, rst_ni)
  `TN_ASSERT(
      SqDecNeedsOutstanding,
      !(p2_valid_q && p2_op_q == SQ_OP_SQH_DEC && !p2_args_q.bad) || (p2_entry.word.outstanding != '0),
      clk_i, rst_ni)
  `TN_ASSERT(
      SqFdoneWithinReserved,
      !(p2_valid_q && p2_op_q == SQ_OP_FDONE && p2_exists) || (32'(p2_args_q.count) <= MAX_FETCH),
      clk_i, rst_ni)

endmodule
