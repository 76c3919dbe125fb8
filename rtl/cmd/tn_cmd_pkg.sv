// tn_cmd private types
package tn_cmd_pkg;
  import tn_pkg::*;

  localparam int unsigned XFER_MAX = 4;
  // XFER_MAX is a power of two, so the request number wraps with the ring
  localparam int unsigned XFER_SEQ_W = $clog2(XFER_MAX);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned DIRECT_DEPTH = 8;
  localparam int unsigned SLOT_IDX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned ADMIN_IDX_W = (ADMIN_TAGS > 1) ? $clog2(ADMIN_TAGS) : 1;
  localparam int unsigned TOTAL_W = CHUNK_W + 1;

  localparam status_t ST_ABORT = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_ABORT_REQUESTED
  };

  localparam status_t ST_INTERNAL = mk_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);

  typedef enum logic [2:0] {
    K_READ  = 3'd0,
    K_WRITE = 3'd1,
    K_FLUSH = 3'd2,
    K_WZ    = 3'd3,
    K_DSM   = 3'd4,
    K_FW    = 3'd5
  } kind_e;

  typedef struct packed {
    logic        active;
    logic        bs4k;
    logic [63:0] size;
  } ns_ent_t;

  // Dispatch queue entry, one per good I/O command
  typedef struct packed {
    tag_t  tag;
    kind_e kind;
    ns_t   ns;
    logic  all_ns;
    logic  bs4k;
    qid_t  sqid;
    seq_t  seq;
  } dq_ent_t;

  // Flush or Write Zeroes for the direct path, with every field it sends
  typedef struct packed {
    tag_t        tag;
    kind_e       kind;
    ns_t         ns;
    logic        all_ns;
    qid_t        sqid;
    cid_t        cid;
    seq_t        seq;
    logic [63:0] slba;
    logic [15:0] nlb;
    logic        fua;
  } direct_ent_t;

  typedef logic [XFER_SEQ_W-1:0] xfer_seq_t;

  typedef struct packed {
    tag_t    tag;
    baddr_t  addr;
    xlen_t   offset;
    seglen_t len;
    logic    h2c;
    xlen_t   total;
    xfer_seq_t seq;
  } xfer_req_t;

  typedef struct packed {
    tag_t tag;
    logic error;
    xfer_seq_t seq;
  } xfer_done_t;

  // One command or firmware transfer ready for chunking
  typedef struct packed {
    tag_t        tag;
    kind_e       kind;
    qid_t        sqid;
    cid_t        cid;
    seq_t        seq;
    ns_t         ns;
    logic        all_ns;
    logic        bs4k;
    chunk_t      last_chunk;
    logic [15:0] slba_lo;
    logic [47:0] slba_hi;
    logic [47:0] slba_hi_inc;
    logic [15:0] nlb;
    logic        fua;
    baddr_t      buf_addr;
    logic        h2c;
    xfer_seq_t   xfer_seq;
  } job_t;

  typedef enum logic [1:0] {
    OP_SET  = 2'd0,
    OP_STOP = 2'd1,
    OP_DONE = 2'd2,
    OP_FAIL = 2'd3
  } op_e;

  typedef struct packed {
    op_e                op;
    tag_t               tag;
    status_t            status;
    logic [TOTAL_W-1:0] total;
    seq_t               seq;
  } prog_op_t;

  typedef struct packed {
    logic [TOTAL_W-1:0] total;
    logic [TOTAL_W-1:0] done;
    status_t            status;
    seq_t               seq;
  } prog_ent_t;

  typedef enum logic [2:0] {
    SK_READ   = 3'd0,
    SK_WRITE  = 3'd1,
    SK_DSM    = 3'd2,
    SK_FW_H2C = 3'd3,
    SK_FW_C2H = 3'd4
  } slot_kind_e;

  typedef struct packed {
    tag_t        tag;
    chunk_t      chunk;
    slot_kind_e  kind;
    ns_t         ns;
    logic [63:0] lba;
    logic [15:0] nlb;
    logic        fua;
    xfer_seq_t   xfer_seq;
    status_t     status;
  } slot_rec_t;

  // Completion request with what tn_ctl needs for its Abort count
  typedef struct packed {
    cpl_req_t cpl;
    logic     io;
    seq_t     seq;
  } cpl_src_t;

  // Flush and Write Zeroes carry slot 0 and no chunk number
  function automatic be_desc_t no_data_desc(tag_t tag, kind_e kind, logic all_ns, ns_t ns,
                                            logic [63:0] slba, logic [15:0] nlb, logic fua);
    be_desc_t desc;
    desc = '{
        tag: tag,
        chunk: '0,
        slot: '0,
        op: BE_FLUSH,
        all_ns: all_ns,
        ns: ns,
        lba: '0,
        nlb: '0,
        fua: 1'b0
    };
    if (kind == K_WZ) begin
      desc.op = BE_WRITE_ZEROES;
      desc.all_ns = 1'b0;
      desc.lba = slba;
      desc.nlb = nlb;
      desc.fua = fua;
    end
    return desc;
  endfunction

  // Sequence numbers wrap, so "a before b" is the sign of a - b
  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // Open Abort slots that name the command and were armed after its fetch
  function automatic logic [ABORT_SLOTS-1:0] abort_match(abort_slot_t [ABORT_SLOTS-1:0] slots,
                                                         logic [ABORT_SLOTS-1:0] open, qid_t sqid,
                                                         cid_t cid, seq_t seq);
    logic [ABORT_SLOTS-1:0] match;
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      match[s] = open[s] && (slots[s].sqid == sqid) && (slots[s].cid == cid) &&
          seq_before(seq, slots[s].seq);
    end
    return match;
  endfunction

  // Lowest slot of a hit vector
  function automatic abort_hit_t first_hit(logic [ABORT_SLOTS-1:0] hits);
    abort_hit_t hit;
    hit.slot = '0;
    for (int s = ABORT_SLOTS - 1; s >= 0; s--) begin
      if (hits[s]) begin
        hit.slot = s[$bits(abort_hit_t)-1:0];
      end
    end
    return hit;
  endfunction

endpackage
