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

endpackage
