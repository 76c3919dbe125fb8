// Sizes and index types shared by the PRP walker modules
package tn_prp_pkg;
  import tn_pkg::*;

  localparam int unsigned CTX_IDX_W = $clog2(PRP_CTXS);
  localparam int unsigned WIN = PRP_CTX_ENTRIES;
  localparam int unsigned WIN_W = $clog2(WIN);
  localparam int unsigned BANKS = 4;
  localparam int unsigned ROW_W = WIN_W - 2;
  localparam int unsigned BANK_DEPTH = PRP_CTXS * (WIN / BANKS);
  localparam int unsigned BANK_AW = CTX_IDX_W + ROW_W;
  localparam int unsigned K_W = 11;

  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;
  typedef logic [CTX_IDX_W:0] ctx_ptr_t;
  typedef logic [K_W-1:0] kidx_t;
  typedef logic [BANK_AW-1:0] bank_addr_t;
  typedef logic [HADDR_W-1:0] entry_t;

  // Statuses of ending records. The SGL descriptor checks complete with DNR
  // set.
  localparam status_t ST_OFFSET = mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID, 1'b0);
  localparam status_t ST_XFER = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
  localparam status_t ST_INTERNAL = mk_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);
  localparam status_t ST_TYPE = mk_status(SCT_GENERIC, SC_SGL_TYPE_INVALID, 1'b1);
  localparam status_t ST_COUNT = mk_status(SCT_GENERIC, SC_SGL_COUNT_INVALID, 1'b1);
  localparam status_t ST_SEGMENT = mk_status(SCT_GENERIC, SC_SGL_SEG_INVALID, 1'b1);
  localparam status_t ST_LENGTH = mk_status(SCT_GENERIC, SC_SGL_LENGTH_INVALID, 1'b1);

  // SGL descriptor buffer
  localparam int unsigned SGL_WIN = 32;
  localparam int unsigned SGL_WIN_W = $clog2(SGL_WIN);
  localparam int unsigned SGL_ROW_W = SGL_WIN_W - 1;
  localparam int unsigned SGL_BANK_DEPTH = PRP_CTXS * (SGL_WIN / 2);
  localparam int unsigned SGL_BANK_AW = CTX_IDX_W + SGL_ROW_W;
  localparam int unsigned SGL_READS = 8;
  localparam int unsigned SGL_READ_W = $clog2(SGL_READS);
  localparam int unsigned DESC_W = 128;

  // Read ctx bit that marks a segment read
  localparam int unsigned SGL_CTX_BIT = 4;

  typedef logic [SGL_WIN_W:0] sgl_pos_t;
  typedef logic [SGL_WIN_W-1:0] sgl_slot_t;
  typedef logic [SGL_BANK_AW-1:0] sgl_addr_t;
  typedef logic [SGL_READ_W-1:0] sgl_read_t;

  // Bytes 12 to 14 of a descriptor mean nothing to the host, so the buffer
  // keeps the walker's segment flags there
  typedef struct packed {
    logic [3:0]  kind;
    logic [3:0]  subtype;
    logic [21:0] unused;
    logic        in_last;
    logic        seg_end;
    logic [31:0] len;
    haddr_t      addr;
  } sgl_desc_t;

  function automatic logic sgl_known(logic [3:0] kind, logic [3:0] subtype);
    return (subtype == '0) && (kind == SGL_DATA_BLOCK || kind == SGL_SEGMENT
        || kind == SGL_LAST_SEGMENT);
  endfunction

  function automatic logic sgl_is_segment(logic [3:0] kind);
    return (kind == SGL_SEGMENT) || (kind == SGL_LAST_SEGMENT);
  endfunction

  // Segment and Last Segment descriptors name whole descriptors
  function automatic logic sgl_segment_ok(logic [3:0] addr_low, logic [31:0] len);
    return (len != '0) && (len[3:0] == '0) && (addr_low == '0);
  endfunction

endpackage
