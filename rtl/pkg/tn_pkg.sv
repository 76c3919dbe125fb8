// Trefoil-NVMe shared sizes, message formats and codes
package tn_pkg;

  // ------------------------------------------------------------------
  // Sizes
  // ------------------------------------------------------------------
  // Widths are fixed at their release values. Counts scale down for
  // proofs and fast tests when TN_SMALL is defined.
`ifdef TN_SMALL
  localparam int unsigned NUM_Q = 4;
  localparam int unsigned NUM_TAGS = 16;
  localparam int unsigned ADMIN_TAGS = 4;
  localparam int unsigned NUM_SLOTS = 8;
`else
  localparam int unsigned NUM_Q = 129;
  localparam int unsigned NUM_TAGS = 1024;
  localparam int unsigned ADMIN_TAGS = 16;
  localparam int unsigned NUM_SLOTS = 128;
`endif
  localparam int unsigned NUM_IO_TAGS = NUM_TAGS - ADMIN_TAGS;
  localparam int unsigned NUM_VEC = NUM_Q;
  localparam int unsigned NUM_NS = 32;
  localparam int unsigned HOST_RIDS = 64;
  localparam int unsigned CTRL_RIDS = 4;
  localparam int unsigned FETCH_ENTRIES = 16;
  localparam int unsigned PRP_CTXS = 8;
  localparam int unsigned PRP_CTX_ENTRIES = 64;
  localparam int unsigned PRP_MAX_ENTRIES = 512;
  localparam int unsigned ABORT_SLOTS = 4;
  localparam int unsigned MAX_FETCH = 8;

  localparam int unsigned QID_W = 8;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned VEC_W = 8;
  localparam int unsigned NS_W = 5;
  localparam int unsigned RID_W = 6;
  localparam int unsigned FIDX_W = 4;
  localparam int unsigned QPTR_W = 16;
  localparam int unsigned CID_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned CHUNK_W = 9;
  localparam int unsigned XLEN_W = 22;
  localparam int unsigned SEGLEN_W = 13;
  localparam int unsigned CTX_W = 16;
  localparam int unsigned BLEN_W = 4;

  localparam int unsigned HADDR_W = 64;
  localparam int unsigned BADDR_W = 40;
  localparam int unsigned BID_W = 4;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned SQE_W = 512;
  localparam int unsigned BAR_AW = 14;
  localparam int unsigned APB_AW = 16;
  localparam int unsigned RB_AW = 16;

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned MDTS = 9;
  localparam int unsigned MAX_XFER_BYTES = PAGE_BYTES << MDTS;
  localparam int unsigned HOST_RD_MAX_BYTES = 512;
  localparam int unsigned HOST_WR_MAX_BYTES = 256;
  localparam int unsigned MQES = 32'hffff;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [VEC_W-1:0] vec_t;
  typedef logic [NS_W-1:0] ns_t;
  typedef logic [RID_W-1:0] rid_t;
  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [CID_W-1:0] cid_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [XLEN_W-1:0] xlen_t;
  typedef logic [SEGLEN_W-1:0] seglen_t;
  typedef logic [CTX_W-1:0] rctx_t;
  typedef logic [BLEN_W-1:0] blen_t;
  typedef logic [HADDR_W-1:0] haddr_t;
  typedef logic [BADDR_W-1:0] baddr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [SQE_W-1:0] sqe_t;

  // ------------------------------------------------------------------
  // NVMe opcodes and status
  // ------------------------------------------------------------------
  typedef enum logic [7:0] {
    OPC_ADM_DELETE_SQ = 8'h00,
    OPC_ADM_CREATE_SQ = 8'h01,
    OPC_ADM_GET_LOG   = 8'h02,
    OPC_ADM_DELETE_CQ = 8'h04,
    OPC_ADM_CREATE_CQ = 8'h05,
    OPC_ADM_IDENTIFY  = 8'h06,
    OPC_ADM_ABORT     = 8'h08,
    OPC_ADM_SET_FEAT  = 8'h09,
    OPC_ADM_GET_FEAT  = 8'h0a,
    OPC_ADM_ASYNC_EVT = 8'h0c
  } adm_opc_e;

  typedef enum logic [7:0] {
    OPC_IO_FLUSH        = 8'h00,
    OPC_IO_WRITE        = 8'h01,
    OPC_IO_READ         = 8'h02,
    OPC_IO_WRITE_ZEROES = 8'h08,
    OPC_IO_DSM          = 8'h09
  } io_opc_e;

  typedef enum logic [2:0] {
    SCT_GENERIC  = 3'h0,
    SCT_CMD_SPEC = 3'h1,
    SCT_MEDIA    = 3'h2,
    SCT_PATH     = 3'h3,
    SCT_VENDOR   = 3'h7
  } sct_e;

  // Generic command status
  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SC_INTERNAL_ERROR = 8'h06;
  localparam logic [7:0] SC_ABORT_REQUESTED = 8'h07;
  localparam logic [7:0] SC_ABORT_SQ_DELETED = 8'h08;
  localparam logic [7:0] SC_INVALID_NS_FORMAT = 8'h0b;
  localparam logic [7:0] SC_SGL_SEG_INVALID = 8'h0d;
  localparam logic [7:0] SC_SGL_COUNT_INVALID = 8'h0e;
  localparam logic [7:0] SC_SGL_LENGTH_INVALID = 8'h0f;
  localparam logic [7:0] SC_SGL_TYPE_INVALID = 8'h11;
  localparam logic [7:0] SC_PRP_OFFSET_INVALID = 8'h13;
  localparam logic [7:0] SC_LBA_OUT_OF_RANGE = 8'h80;
  // Command specific status
  localparam logic [7:0] SC_CQ_INVALID = 8'h00;
  localparam logic [7:0] SC_INVALID_QID = 8'h01;
  localparam logic [7:0] SC_INVALID_QSIZE = 8'h02;
  localparam logic [7:0] SC_INVALID_VECTOR = 8'h08;

  // CQE DW3[31:17]
  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    sct_e       sct;
    logic [7:0] sc;
  } status_t;

  localparam status_t STATUS_OK = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_SUCCESS
  };

  function automatic status_t mk_status(sct_e sct, logic [7:0] sc, logic dnr);
    status_t s;
    s.dnr  = dnr;
    s.more = 1'b0;
    s.crd  = 2'd0;
    s.sct  = sct;
    s.sc   = sc;
    return s;
  endfunction

  // Only the type and code decide success
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic status_is_ok(status_t s);
    return (s.sct == SCT_GENERIC) && (s.sc == SC_SUCCESS);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------
  // Controller registers seen by several units
  // ------------------------------------------------------------------
  typedef struct packed {
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic       en;
  } cc_t;

  typedef enum logic [1:0] {
    SHST_NORMAL   = 2'b00,
    SHST_OCCURING = 2'b01,
    SHST_COMPLETE = 2'b10
  } shst_e;

  typedef struct packed {
    logic  pp;
    logic  nssro;
    shst_e shst;
    logic  cfs;
    logic  rdy;
  } csts_t;

  typedef struct packed {
    logic [11:0] acqs;
    logic [11:0] asqs;
  } aqa_t;

  typedef enum logic [1:0] {
    PRIO_URGENT = 2'd0,
    PRIO_HIGH   = 2'd1,
    PRIO_MEDIUM = 2'd2,
    PRIO_LOW    = 2'd3
  } prio_e;

  // Arbitration settings (Set Features, Arbitration)
  typedef struct packed {
    logic       wrr;
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
    logic [2:0] ab;
  } arb_cfg_t;

  // Interrupt coalescing (Set Features, Interrupt Coalescing)
  typedef struct packed {
    logic [15:0] tick_cycles;
    logic [7:0]  time_ticks;
    logic [7:0]  thr;
  } coal_cfg_t;

  typedef struct packed {
    baddr_t     base;
    logic [7:0] count;
  } slot_cfg_t;

  typedef struct packed {
    logic [3:0]  hyst;
    logic [15:0] idle_thr;
  } pwr_cfg_t;

  // ------------------------------------------------------------------
  // Register bus from tn_regs to table owners
  // ------------------------------------------------------------------
  // One request at a time. The target raises rsp valid exactly once per
  // accepted request, one or more cycles after the handshake.
  typedef struct packed {
    logic             write;
    logic [RB_AW-1:0] addr;
    logic [31:0]      wdata;
    logic [3:0]       strb;
  } rb_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } rb_rsp_t;

  // ------------------------------------------------------------------
  // Firmware events
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    DBERR_NO_QUEUE = 2'd0,
    DBERR_RANGE    = 2'd1,
    DBERR_CQ_HEAD  = 2'd2
  } dberr_e;

  typedef struct packed {
    dberr_e reason;
    logic   cq;
    qid_t   qid;
    qptr_t  value;
  } dberr_t;

  // One bit per event source, each a one-cycle pulse
  typedef struct packed {
    logic mb_refused;
    logic abort_done;
    logic shutdown_quiet;
    logic reset_quiet;
    logic enabled;
    logic stray_beat;
    logic host_wr_err;
    logic sqe_rd_err;
    logic xfer_done;
    logic admin_cmd;
    logic inv_db;
  } fw_evt_t;

  // ------------------------------------------------------------------
  // Doorbells, arbitration and fetch
  // ------------------------------------------------------------------
  typedef struct packed {
    logic  cq;
    qid_t  qid;
    qptr_t value;
  } db_evt_t;

  typedef struct packed {
    qid_t       qid;
    logic [3:0] count;
  } grant_t;

  typedef struct packed {
    qid_t       qid;
    fidx_t      fidx;
    logic [3:0] max_count;
  } rsv_req_t;

  typedef struct packed {
    qid_t       qid;
    fidx_t      fidx;
    logic [3:0] count;
    qptr_t      head;
    haddr_t     addr;
    qid_t       cqid;
  } rsv_rsp_t;

  typedef struct packed {
    qid_t       qid;
    logic [3:0] count;
  } fdone_t;

  typedef struct packed {
    tag_t tag;
    qid_t sqid;
    seq_t seq;
    sqe_t sqe;
  } sqe_msg_t;

  typedef struct packed {
    qid_t sqid;
    qid_t cqid;
    cid_t cid;
    seq_t seq;
  } cinfo_t;

  typedef struct packed {
    tag_t   tag;
    cinfo_t info;
  } cinfo_wr_t;

  // ------------------------------------------------------------------
  // Queue creation
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    QOP_CREATE_SQ = 2'd0,
    QOP_CREATE_CQ = 2'd1
  } qop_e;

  typedef struct packed {
    qop_e   op;
    qid_t   qid;
    haddr_t base;
    qptr_t  size;
    qid_t   cqid;
    vec_t   vector;
    logic   ien;
    prio_e  prio;
  } qop_req_t;

  // ------------------------------------------------------------------
  // Completion path
  // ------------------------------------------------------------------
  typedef struct packed {
    tag_t        tag;
    status_t     status;
    logic [31:0] dw0;
  } cpl_req_t;

  typedef struct packed {
    qid_t cqid;
    logic drain;
  } cqp_req_t;

  typedef struct packed {
    qid_t   cqid;
    logic   ok;
    haddr_t addr;
    logic   phase;
    vec_t   vector;
    logic   ien;
  } cqp_rsp_t;

  typedef struct packed {
    qid_t sqid;
    logic dec;
  } sqh_req_t;

  typedef struct packed {
    qid_t  sqid;
    qptr_t head;
  } sqh_rsp_t;

  // ------------------------------------------------------------------
  // PRP translation and data movement
  // ------------------------------------------------------------------
  // With sgl set, prp1 and prp2 hold SGL1 (address, then length and
  // identifier)
  typedef struct packed {
    tag_t   tag;
    haddr_t prp1;
    haddr_t prp2;
    xlen_t  offset;
    xlen_t  length;
    xlen_t  total;
    logic   sgl;
  } prp_req_t;

  typedef struct packed {
    haddr_t  addr;
    seglen_t len;
  } hseg_t;

  typedef struct packed {
    tag_t    tag;
    hseg_t   seg0;
    hseg_t   seg1;
    status_t status;
    logic    last;
    logic    more;
  } prp_chunk_t;

  // A chunk is one piece, or several with more set on all but the last.
  // A closing piece has more clear, no segments and an error status.
  typedef struct packed {
    slot_t   slot;
    tag_t    tag;
    chunk_t  chunk;
    logic    h2c;
    hseg_t   seg0;
    hseg_t   seg1;
    baddr_t  buf_addr;
    logic    more;
    status_t status;
  } dma_chunk_t;

  // Start the move of a filled c2h slot, or drop the slot without a move
  typedef struct packed {
    slot_t slot;
    logic  drop;
  } dma_go_t;

  typedef struct packed {
    slot_t   slot;
    logic    h2c;
    status_t status;
    logic    drop;
  } dma_evt_t;

  // SGL descriptor identifier, byte 15 of a descriptor
  typedef enum logic [3:0] {
    SGL_DATA_BLOCK   = 4'h0,
    SGL_BIT_BUCKET   = 4'h1,
    SGL_SEGMENT      = 4'h2,
    SGL_LAST_SEGMENT = 4'h3
  } sgl_type_e;

  // Identify Controller SGLS: dword granular data blocks, and an SGL
  // longer than the transfer is accepted
  localparam logic [31:0] SGL_SUPPORT = 32'h0004_0002;

  // ------------------------------------------------------------------
  // Host AXI clients (tn_hif)
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    HRESP_OK     = 2'd0,
    HRESP_POISON = 2'd1,
    HRESP_UR     = 2'd2,
    HRESP_CA     = 2'd3
  } hresp_e;

  typedef struct packed {
    haddr_t addr;
    blen_t  len;
    rctx_t  ctx;
  } hrd_req_t;

  typedef struct packed {
    data_t  data;
    rctx_t  ctx;
    logic   last;
    hresp_e resp;
  } hrd_beat_t;

  typedef struct packed {
    haddr_t addr;
    blen_t  len;
  } hwr_req_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } hwr_beat_t;

  // ------------------------------------------------------------------
  // Back end
  // ------------------------------------------------------------------
  typedef enum logic [2:0] {
    BE_READ         = 3'd0,
    BE_WRITE        = 3'd1,
    BE_FLUSH        = 3'd2,
    BE_WRITE_ZEROES = 3'd3,
    BE_DSM          = 3'd4
  } be_op_e;

  typedef struct packed {
    tag_t        tag;
    chunk_t      chunk;
    slot_t       slot;
    be_op_e      op;
    logic        all_ns;
    ns_t         ns;
    logic [63:0] lba;
    logic [15:0] nlb;
    logic        fua;
  } be_desc_t;

  typedef struct packed {
    tag_t    tag;
    chunk_t  chunk;
    slot_t   slot;
    status_t status;
  } be_rsp_t;

  typedef struct packed {
    logic all;
    tag_t tag;
  } be_cancel_t;

  // ------------------------------------------------------------------
  // Abort hook
  // ------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    qid_t sqid;
    cid_t cid;
    seq_t seq;
  } abort_slot_t;

  typedef struct packed {logic [$clog2(ABORT_SLOTS)-1:0] slot;} abort_hit_t;

  // ------------------------------------------------------------------
  // Clock-gated units
  // ------------------------------------------------------------------
  typedef enum logic [3:0] {
    U_QTAB = 4'd0,
    U_ARB  = 4'd1,
    U_SQF  = 4'd2,
    U_CMD  = 4'd3,
    U_PRP  = 4'd4,
    U_DMA  = 4'd5,
    U_HIF  = 4'd6,
    U_CQ   = 4'd7,
    U_IRQ  = 4'd8
  } unit_e;

  localparam int unsigned NUM_UNITS = 9;

  typedef enum logic [2:0] {
    Q_RUN     = 3'd0,
    Q_REQUEST = 3'd1,
    Q_STOPPED = 3'd2,
    Q_EXIT    = 3'd3,
    Q_DENIED  = 3'd4
  } qstate_e;

endpackage
