// Queue table words, pipeline operations and results
package tn_qtab_pkg;

  import tn_pkg::*;

  localparam int unsigned QIDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned BASE_W = HADDR_W - PAGE_SHIFT;
  localparam int unsigned OUTSTANDING_W = TAG_W + 1;
  localparam int unsigned FREE_W = QPTR_W;
  localparam int unsigned INFLIGHT_W = TAG_W + 1;
  localparam int unsigned COUNT_W = 4;

  // A CQ may have this many commands in flight beyond its free entries
  localparam int unsigned CQ_SLACK = 7;

  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [BASE_W-1:0] base_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [FREE_W-1:0] free_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // Register bus fields of the queue table window
  localparam logic [2:0] RB_BASE_LO = 3'd0;
  localparam logic [2:0] RB_BASE_HI = 3'd1;
  localparam logic [2:0] RB_SIZE = 3'd2;
  localparam logic [2:0] RB_CFG = 3'd3;
  localparam logic [2:0] RB_SQ_TAIL = 3'd4;
  localparam logic [2:0] RB_SQ_ISSUE_HEAD = 3'd5;
  localparam logic [2:0] RB_SQ_HEAD = 3'd6;
  localparam logic [2:0] RB_CQ_HEAD = 3'd4;
  localparam logic [2:0] RB_CQ_TAIL = 3'd5;
  localparam logic [2:0] RB_CQ_PHASE = 3'd6;
  localparam int unsigned RB_EXISTS_BIT = 16;

  typedef enum logic [2:0] {
    SQ_OP_DB       = 3'd0,
    SQ_OP_RSV      = 3'd1,
    SQ_OP_FDONE    = 3'd2,
    SQ_OP_SQH_READ = 3'd3,
    SQ_OP_SQH_DEC  = 3'd4,
    SQ_OP_CREATE   = 3'd5,
    SQ_OP_LOAD     = 3'd6,
    SQ_OP_RB       = 3'd7
  } sq_op_e;

  typedef enum logic [2:0] {
    CQ_OP_DB     = 3'd0,
    CQ_OP_POST   = 3'd1,
    CQ_OP_CREATE = 3'd2,
    CQ_OP_LOAD   = 3'd3,
    CQ_OP_RB     = 3'd4
  } cq_op_e;

  typedef struct packed {
    base_t                    base;
    qptr_t                    size;
    qid_t                     cqid;
    prio_e                    prio;
    qptr_t                    tail;
    qptr_t                    issue_head;
    qptr_t                    head;
    logic [OUTSTANDING_W-1:0] outstanding;
  } sq_word_t;

  typedef struct packed {
    logic     exists;
    sq_word_t word;
  } sq_entry_t;

  typedef struct packed {
    base_t base;
    qptr_t size;
    vec_t  vector;
    logic  ien;
    qptr_t tail;
    logic  phase;
    qptr_t head;
  } cq_word_t;

  typedef struct packed {
    logic     exists;
    logic     waiting;
    cq_word_t word;
  } cq_entry_t;

  // Operation as it travels down a pipeline
  typedef struct packed {
    logic   bad;
    qidx_t  qidx;
    qid_t   qid;
    qptr_t  value;
    count_t count;
    fidx_t  fidx;
  } op_args_t;

  // Results held in the last stage
  typedef struct packed {
    logic        dberr;
    dberr_e      reason;
    count_t      count;
    qptr_t       head;
    haddr_t      addr;
    qid_t        cqid;
    status_t     status;
    logic [31:0] rdata;
    logic        rb_err;
  } sq_result_t;

  typedef struct packed {
    logic        dberr;
    dberr_e      reason;
    logic        ok;
    haddr_t      addr;
    logic        phase;
    vec_t        vector;
    logic        ien;
    logic        drain;
    free_t       released;
    status_t     status;
    logic [31:0] rdata;
    logic        rb_err;
  } cq_result_t;

  // Entries that fit before the 4 KiB page, the wrap point or the limit, at most 8
  function automatic count_t clip8(logic [16:0] value);
    if (|value[16:3]) begin
      return count_t'(8);
    end
    return count_t'(value[2:0]);
  endfunction

  function automatic count_t min_count(count_t a, count_t b);
    return (a < b) ? a : b;
  endfunction

  // Fields of a register bus address inside the queue table window. Each
  // helper looks at its own bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rb_in_window(logic [RB_AW-1:0] addr);
    return addr[15:14] == 2'b01;
  endfunction

  function automatic logic rb_table(logic [RB_AW-1:0] addr);
    return addr[13];
  endfunction

  function automatic qid_t rb_qid(logic [RB_AW-1:0] addr);
    return addr[12:5];
  endfunction

  function automatic logic [2:0] rb_field(logic [RB_AW-1:0] addr);
    return addr[4:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
