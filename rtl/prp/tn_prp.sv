// PRP and SGL walker
//
// Each request takes the next walker context in order, as a PRP or an SGL
// context. The list walker reads PRP lists into 64-entry windows and the SGL
// walker reads segments into 32-descriptor windows, both ahead of the
// emitters, which turn the head context into records of each 4 KiB chunk of
// transfer offset. A context is released with its final record, and that
// record waits until no host read of the context is outstanding.
module tn_prp
  import tn_pkg::*;
  import tn_prp_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    input  logic       ret_i,
    output logic       busy_o,
    output logic       idle_o,
    input  logic       hrd_en_i,
    input  logic       prp_valid_i,
    output logic       prp_ready_o,
    input  prp_req_t   prp_i,
    output logic       prpc_valid_o,
    input  logic       prpc_ready_i,
    output prp_chunk_t prpc_o,
    input  logic       skip_valid_i,
    output logic       skip_ready_o,
    input  tag_t       skip_i,
    output logic       hrd_valid_o,
    input  logic       hrd_ready_i,
    output hrd_req_t   hrd_o,
    input  logic       hrdb_valid_i,
    output logic       hrdb_ready_o,
    input  hrd_beat_t  hrdb_i
);

  `include "tn_assert.svh"

  localparam int unsigned END_W = XLEN_W + 1;

  typedef logic [END_W-1:0] xend_t;

  typedef enum logic [2:0] {
    E_START,
    E_CALC,
    E_SIZE,
    E_WAIT,
    E_READ,
    E_OUT,
    E_FINAL,
    E_SGL
  } emit_e;

  // ------------------------------------------------------------------
  // Input stage and context ring
  // ------------------------------------------------------------------
  logic in_valid_q;
  prp_req_t in_q;
  ctx_ptr_t head_q, head_d;
  ctx_ptr_t tail_q;
  ctx_idx_t h;
  ctx_idx_t t;
  logic [CTX_IDX_W:0] count_q, count_d;
  logic alloc;
  logic release_ctx;

  // Context parameters, valid between head and tail
  tag_t tag_q[PRP_CTXS];
  haddr_t prp1_q[PRP_CTXS];
  haddr_t prp2_q[PRP_CTXS];
  xend_t start_q[PRP_CTXS];
  xend_t end_q[PRP_CTXS];
  kidx_t lastk_q[PRP_CTXS];
  logic [PRP_CTXS-1:0] list_q;
  logic [PRP_CTXS-1:0] more_q;
  logic [PRP_CTXS-1:0] sgl_q;

  // Context control
  logic [PRP_CTXS-1:0] skip_q, skip_d;
  logic [PRP_CTXS-1:0] err_valid_q, err_valid_d;
  kidx_t err_k_q[PRP_CTXS], err_k_d[PRP_CTXS];
  logic [PRP_CTXS-1:0] err_xfer_q, err_xfer_d;
  logic [WIN-1:0] entry_valid_q[PRP_CTXS], entry_valid_d[PRP_CTXS];
  logic [PRP_CTXS-1:0] halt_q, halt_d;
  logic [PRP_CTXS-1:0] ctx_reading;

  xend_t in_end;
  logic [END_W:0] in_span;
  logic in_has_total_q;
  logic [END_W:0] total_span;
  kidx_t in_lastk;
  kidx_t total_lastk;

  assign h = head_q[CTX_IDX_W-1:0];
  assign t = tail_q[CTX_IDX_W-1:0];
  assign alloc = in_valid_q && (count_q != (CTX_IDX_W + 1)'(PRP_CTXS));
  assign prp_ready_o = !in_valid_q || alloc;
  assign in_end = xend_t'(in_q.offset) + xend_t'(in_q.length);
  assign in_span = (END_W + 1)'(in_q.prp1[PAGE_SHIFT-1:0]) + (END_W + 1)'(in_q.offset)
      + (END_W + 1)'(in_q.length) - 1'b1;
  assign total_span = (END_W + 1)'(in_q.prp1[PAGE_SHIFT-1:0]) + (END_W + 1)'(in_q.total) - 1'b1;
  assign in_lastk = kidx_t'(in_span >> PAGE_SHIFT);
  assign total_lastk = kidx_t'(total_span >> PAGE_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else if (clr_i) begin
      in_valid_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      if (prp_valid_i && prp_ready_o) begin
        in_valid_q <= 1'b1;
      end else if (alloc) begin
        in_valid_q <= 1'b0;
      end
      if (alloc) begin
        tail_q <= tail_q + 1'b1;
      end
      head_q  <= head_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prp_valid_i && prp_ready_o) begin
      in_q <= prp_i;
      in_has_total_q <= (prp_i.total != '0);
    end
    if (alloc) begin
      tag_q[t]   <= in_q.tag;
      prp1_q[t]  <= in_q.prp1;
      prp2_q[t]  <= in_q.prp2;
      start_q[t] <= xend_t'(in_q.offset);
      end_q[t]   <= in_end;
      lastk_q[t] <= in_lastk;

      // PRP2 is a list when the whole command, not just this request, runs
      // past the second page. A total of 0 or one short of the request end
      // falls back to the request end.
      list_q[t]  <= !in_q.sgl && ((in_lastk >= 2) || (in_has_total_q && total_lastk >= 2));
      more_q[t]  <= in_has_total_q && (total_lastk > in_lastk);
      sgl_q[t]   <= in_q.sgl;
    end
  end

  always_comb begin
    head_d  = head_q;
    count_d = count_q;
    if (release_ctx) begin
      head_d = head_q + 1'b1;
    end
    case ({
      alloc, release_ctx
    })
      2'b10:   count_d = count_q + 1'b1;
      2'b01:   count_d = count_q - 1'b1;
      default: count_d = count_q;
    endcase
  end

  // ------------------------------------------------------------------
  // List reader
  // ------------------------------------------------------------------
  ctx_idx_t w;
  kidx_t need_k_q, need_k_d;
  logic list_busy;
  logic list_idle;
  logic walk_err;
  kidx_t walk_err_k;
  logic [BANKS-1:0] bank_we;
  bank_addr_t [BANKS-1:0] bank_waddr;
  entry_t [BANKS-1:0] bank_wdata;
  logic beat_valid;
  ctx_idx_t beat_ctx;
  logic [WIN-1:0] beat_set;
  logic beat_err;
  logic beat_err_xfer;
  kidx_t beat_err_k;
  logic list_hrd_valid;
  hrd_req_t list_hrd;
  logic list_hrdb_valid;
  logic sgl_hold;
  ctx_idx_t sgl_w;
  logic sgl_busy;
  logic sgl_idle;
  logic sgl_hrd_valid;
  hrd_req_t sgl_hrd;
  logic sgl_hrdb_valid;
  logic [PRP_CTXS-1:0] sgl_reading;
  sgl_pos_t sgl_pos;
  logic sgl_halt;
  logic sgl_clear;
  sgl_slot_t sgl_clear_slot;
  logic sgl_re;
  sgl_slot_t sgl_rslot;
  sgl_desc_t [1:0] sgl_pair;
  logic [SGL_WIN-1:0] sgl_head_valid;
  logic [SGL_WIN-1:0] sgl_head_fault;
  logic sgl_emit_busy;
  logic sgl_present;
  logic sgl_rec_valid;
  prp_chunk_t sgl_rec;
  logic sgl_release;

  tn_prp_list u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .busy_o         (list_busy),
      .idle_o         (list_idle),
      .head_i         (head_q),
      .tail_i         (tail_q),
      .need_k_i       (need_k_q),
      .release_i      (release_ctx),
      .walk_o         (w),
      .walk_list_i    (list_q[w]),
      .walk_stop_i    (skip_q[w] || halt_q[w] || err_valid_q[w] || !hrd_en_i),
      .walk_prp2_i    (prp2_q[w]),
      .walk_lastk_i   (lastk_q[w]),
      .walk_more_i    (more_q[w]),
      .walk_err_o     (walk_err),
      .walk_err_k_o   (walk_err_k),
      .hold_i         (sgl_hold),
      .ctx_reading_o  (ctx_reading),
      .hrd_valid_o    (list_hrd_valid),
      .hrd_ready_i    (hrd_ready_i),
      .hrd_o          (list_hrd),
      .hrdb_valid_i   (list_hrdb_valid),
      .hrdb_ready_o   (hrdb_ready_o),
      .hrdb_i         (hrdb_i),
      .bank_we_o      (bank_we),
      .bank_waddr_o   (bank_waddr),
      .bank_wdata_o   (bank_wdata),
      .beat_valid_o   (beat_valid),
      .beat_ctx_o     (beat_ctx),
      .beat_set_o     (beat_set),
      .beat_err_o     (beat_err),
      .beat_err_xfer_o(beat_err_xfer),
      .beat_err_k_o   (beat_err_k)
  );

  // ------------------------------------------------------------------
  // Entry buffer
  // ------------------------------------------------------------------
  logic [BANKS-1:0] bank_re;
  bank_addr_t [BANKS-1:0] bank_raddr;
  entry_t [BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    tn_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(64)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .ret_i  (ret_i),
        .we_i   (bank_we[b] && !ret_i),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b] && !ret_i),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // ------------------------------------------------------------------
  // Emitter
  // ------------------------------------------------------------------
  emit_e emit_state_q, emit_state_d;
  xend_t cur_q, cur_d;
  xend_t x_q, x_d;
  xend_t chunk_end_q, chunk_end_d;
  seglen_t len0_q, len0_d;
  seglen_t len1_q, len1_d;
  kidx_t ka_q, ka_d;
  status_t final_q, final_d;
  prp_chunk_t out_q, out_d;
  logic emit_busy;
  logic emit_clear;
  kidx_t emit_clear_k;
  logic emit_active;

  logic head_list;
  kidx_t kb;
  logic need1;
  kidx_t kmax;
  logic have_a;
  logic have_b;
  logic [1:0] bank_a;
  logic [1:0] bank_b;
  xend_t next_4k;
  xend_t size_len;
  logic [PAGE_SHIFT:0] size_room;
  haddr_t page_a;
  haddr_t page_b;
  logic bad_a;
  logic bad_b;
  logic stepping;
  logic starved;

  assign emit_active = (count_q != '0);
  assign head_list = list_q[h];
  assign kb = ka_q + 1'b1;
  assign need1 = (len1_q != '0);
  assign kmax = need1 ? kb : ka_q;
  assign bank_a = 2'(ka_q - 1'b1);
  assign bank_b = 2'(ka_q);
  assign have_a = (ka_q == '0) || !head_list || entry_valid_q[h][WIN_W'(ka_q-1'b1)];
  assign have_b = !need1 || !head_list || entry_valid_q[h][WIN_W'(ka_q)];
  assign next_4k = {cur_q[END_W-1:PAGE_SHIFT] + 1'b1, PAGE_SHIFT'(0)};
  assign size_len = chunk_end_q - cur_q;
  assign size_room = (PAGE_SHIFT + 1)'(PAGE_BYTES) - (PAGE_SHIFT + 1)'(x_q[PAGE_SHIFT-1:0]);

  assign stepping = head_list && (need_k_q < ka_q);

  // With host reads stopped, an entry that is not here once the context has
  // no read out will never come
  assign starved = !hrd_en_i && head_list && !ctx_reading[h];

  always_comb begin
    bank_re = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_raddr[b] = {h, ROW_W'((ka_q - 1'b1) >> 2)};
      if (2'(b) == bank_b) begin
        bank_raddr[b] = {h, ROW_W'(ka_q >> 2)};
      end
    end
    if (emit_state_q == E_WAIT && head_list) begin
      bank_re[bank_a] = (ka_q != '0);
      bank_re[bank_b] = need1;
    end
  end

  always_comb begin
    page_a = (ka_q == '0) ? prp1_q[h] : (head_list ? bank_rdata[bank_a] : prp2_q[h]);
    page_b = head_list ? bank_rdata[bank_b] : prp2_q[h];
    bad_a  = (ka_q != '0) && (page_a[PAGE_SHIFT-1:0] != '0);
    bad_b  = need1 && (page_b[PAGE_SHIFT-1:0] != '0);
  end

  always_comb begin
    emit_state_d = emit_state_q;
    cur_d = cur_q;
    x_d = x_q;
    chunk_end_d = chunk_end_q;
    len0_d = len0_q;
    len1_d = len1_q;
    ka_d = ka_q;
    final_d = final_q;
    out_d = out_q;
    need_k_d = need_k_q;
    release_ctx = 1'b0;
    emit_clear = 1'b0;
    emit_clear_k = ka_q;
    emit_busy = 1'b0;

    case (emit_state_q)
      E_START: begin
        if (emit_active) begin
          emit_busy = 1'b1;
          if (sgl_q[h]) begin
            emit_state_d = E_SGL;
          end else if (skip_q[h]) begin
            final_d = STATUS_OK;
            emit_state_d = E_FINAL;
          end else if (prp1_q[h][1:0] != '0) begin
            final_d = ST_OFFSET;
            emit_state_d = E_FINAL;
          end else begin
            cur_d = start_q[h];
            emit_state_d = E_CALC;
          end
        end
      end

      E_CALC: begin
        emit_busy = 1'b1;
        x_d = xend_t'(prp1_q[h][PAGE_SHIFT-1:0]) + cur_q;
        chunk_end_d = (end_q[h] < next_4k) ? end_q[h] : next_4k;
        emit_state_d = E_SIZE;
      end

      E_SIZE: begin
        emit_busy = 1'b1;
        ka_d = kidx_t'(x_q >> PAGE_SHIFT);
        if (size_len < xend_t'(size_room)) begin
          len0_d = seglen_t'(size_len);
          len1_d = '0;
        end else begin
          len0_d = seglen_t'(size_room);
          len1_d = seglen_t'(size_len) - seglen_t'(size_room);
        end
        emit_state_d = E_WAIT;
      end

      E_WAIT: begin
        if (skip_q[h]) begin
          emit_busy = 1'b1;
          final_d = STATUS_OK;
          emit_state_d = E_FINAL;
        end else if (head_list && err_valid_q[h] && err_k_q[h] <= kmax) begin
          emit_busy = 1'b1;
          final_d = err_xfer_q[h] ? ST_XFER : ST_OFFSET;
          emit_state_d = E_FINAL;
        end else if (stepping && entry_valid_q[h][WIN_W'(need_k_q-1'b1)]) begin
          // Entries ahead of a request that starts past the first page
          emit_busy = 1'b1;
          emit_clear = 1'b1;
          emit_clear_k = need_k_q;
          need_k_d = need_k_q + 1'b1;
        end else if (!stepping && have_a && have_b) begin
          emit_busy = 1'b1;
          emit_state_d = E_READ;
        end else if (starved) begin
          emit_busy = 1'b1;
          final_d = ST_INTERNAL;
          emit_state_d = E_FINAL;
        end
      end

      E_READ: begin
        emit_busy = 1'b1;
        if (skip_q[h]) begin
          final_d = STATUS_OK;
          emit_state_d = E_FINAL;
        end else if (bad_a || bad_b) begin
          final_d = ST_OFFSET;
          emit_state_d = E_FINAL;
        end else begin
          out_d.tag = tag_q[h];
          out_d.seg0.addr = {page_a[HADDR_W-1:PAGE_SHIFT], x_q[PAGE_SHIFT-1:0]};
          out_d.seg0.len = len0_q;
          out_d.seg1.addr = {page_b[HADDR_W-1:PAGE_SHIFT], PAGE_SHIFT'(0)};
          out_d.seg1.len = len1_q;
          out_d.status = STATUS_OK;
          out_d.last = (chunk_end_q == end_q[h]);
          out_d.more = 1'b0;
          emit_state_d = E_OUT;
        end
      end

      E_OUT: begin
        if (prpc_valid_o) begin
          emit_busy = 1'b1;
        end
        if (prpc_valid_o && prpc_ready_i) begin
          if (head_list && ka_q != '0 && out_q.status == STATUS_OK && out_q.seg0.len != '0) begin
            emit_clear = 1'b1;
            emit_clear_k = ka_q;
            need_k_d = ka_q + 1'b1;
          end
          if (out_q.last) begin
            release_ctx = 1'b1;
            need_k_d = kidx_t'(1);
            emit_state_d = E_START;
          end else if (skip_q[h]) begin
            final_d = STATUS_OK;
            emit_state_d = E_FINAL;
          end else begin
            cur_d = chunk_end_q;
            emit_state_d = E_CALC;
          end
        end
      end

      E_FINAL: begin
        if (!ctx_reading[h]) begin
          emit_busy = 1'b1;
          out_d.tag = tag_q[h];
          out_d.seg0 = '0;
          out_d.seg1 = '0;
          out_d.status = final_q;
          out_d.last = 1'b1;
          out_d.more = 1'b0;
          emit_state_d = E_OUT;
        end
      end

      E_SGL: begin
        emit_busy = sgl_emit_busy;
        if (sgl_release) begin
          release_ctx = 1'b1;
          need_k_d = kidx_t'(1);
          emit_state_d = E_START;
        end
      end

      default: emit_state_d = E_START;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_state_q <= E_START;
      need_k_q <= kidx_t'(1);
    end else if (clr_i) begin
      emit_state_q <= E_START;
      need_k_q <= kidx_t'(1);
    end else begin
      emit_state_q <= emit_state_d;
      need_k_q <= need_k_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q <= cur_d;
    x_q <= x_d;
    chunk_end_q <= chunk_end_d;
    len0_q <= len0_d;
    len1_q <= len1_d;
    ka_q <= ka_d;
    final_q <= final_d;
    out_q <= out_d;
  end

  // The final record of a request waits for its last list read
  assign prpc_valid_o = ((emit_state_q == E_OUT) && (!out_q.last || !ctx_reading[h]))
      || ((emit_state_q == E_SGL) && sgl_rec_valid);
  assign prpc_o = (emit_state_q == E_SGL) ? sgl_rec : out_q;

  // ------------------------------------------------------------------
  // SGL walker and emitter
  // ------------------------------------------------------------------
  // Segment reads carry their walker in one ctx bit
  assign sgl_hrdb_valid = hrdb_valid_i && hrdb_i.ctx[SGL_CTX_BIT];
  assign list_hrdb_valid = hrdb_valid_i && !hrdb_i.ctx[SGL_CTX_BIT];

  tn_prp_sgl u_sgl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .ret_i            (ret_i),
      .hrd_en_i         (hrd_en_i),
      .busy_o           (sgl_busy),
      .idle_o           (sgl_idle),
      .head_i           (head_q),
      .tail_i           (tail_q),
      .release_i        (release_ctx),
      .walk_o           (sgl_w),
      .walk_sgl_i       (sgl_q[sgl_w]),
      .walk_skip_i      (skip_q[sgl_w]),
      .walk_addr_i      (prp1_q[sgl_w]),
      .walk_word_i      (prp2_q[sgl_w]),
      .list_issue_i     (list_hrd_valid),
      .issue_hold_o     (sgl_hold),
      .ctx_reading_o    (sgl_reading),
      .hrd_valid_o      (sgl_hrd_valid),
      .hrd_ready_i      (hrd_ready_i),
      .hrd_o            (sgl_hrd),
      .hrdb_valid_i     (sgl_hrdb_valid),
      .hrdb_i           (hrdb_i),
      .emit_pos_i       (sgl_pos),
      .emit_halt_i      (sgl_halt),
      .emit_clear_i     (sgl_clear),
      .emit_clear_slot_i(sgl_clear_slot),
      .emit_re_i        (sgl_re),
      .emit_rslot_i     (sgl_rslot),
      .emit_pair_o      (sgl_pair),
      .head_valid_o     (sgl_head_valid),
      .head_fault_o     (sgl_head_fault)
  );

  tn_prp_sgl_emit u_sgl_emit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .hrd_en_i    (hrd_en_i),
      .busy_o      (sgl_emit_busy),
      .present_o   (sgl_present),
      .active_i    (emit_state_q == E_SGL),
      .tag_i       (tag_q[h]),
      .end_i       (end_q[h]),
      .sgl_addr_i  (prp1_q[h]),
      .sgl_word_i  (prp2_q[h]),
      .skip_i      (skip_q[h]),
      .reading_i   (sgl_reading[h]),
      .head_valid_i(sgl_head_valid),
      .head_fault_i(sgl_head_fault),
      .re_o        (sgl_re),
      .rslot_o     (sgl_rslot),
      .pair_i      (sgl_pair),
      .clear_o     (sgl_clear),
      .clear_slot_o(sgl_clear_slot),
      .halt_o      (sgl_halt),
      .pos_o       (sgl_pos),
      .rec_valid_o (sgl_rec_valid),
      .rec_ready_i (prpc_ready_i),
      .rec_o       (sgl_rec),
      .release_o   (sgl_release)
  );

  // Only one walker is in its issue state at a time
  assign hrd_valid_o = list_hrd_valid || sgl_hrd_valid;
  assign hrd_o = sgl_hrd_valid ? sgl_hrd : list_hrd;

  // ------------------------------------------------------------------
  // Context control updates
  // ------------------------------------------------------------------
  assign skip_ready_o = emit_active;

  always_comb begin
    skip_d = skip_q;
    halt_d = halt_q;
    err_valid_d = err_valid_q;
    err_xfer_d = err_xfer_q;
    for (int unsigned c = 0; c < PRP_CTXS; c++) begin
      err_k_d[c] = err_k_q[c];
      entry_valid_d[c] = entry_valid_q[c];
    end

    if (skip_valid_i && skip_ready_o) begin
      skip_d[h] = 1'b1;
    end

    // A request that ends early stops its list reads
    if (emit_state_d == E_FINAL && emit_state_q != E_FINAL) begin
      halt_d[h] = 1'b1;
    end

    if (walk_err && (!err_valid_q[w] || walk_err_k < err_k_q[w])) begin
      err_valid_d[w] = 1'b1;
      err_k_d[w] = walk_err_k;
      err_xfer_d[w] = 1'b0;
    end

    if (beat_err && (!err_valid_q[beat_ctx] || beat_err_k < err_k_q[beat_ctx])) begin
      err_valid_d[beat_ctx] = 1'b1;
      err_k_d[beat_ctx] = beat_err_k;
      err_xfer_d[beat_ctx] = beat_err_xfer;
    end

    if (beat_valid) begin
      entry_valid_d[beat_ctx] = entry_valid_q[beat_ctx] | beat_set;
    end

    if (emit_clear) begin
      entry_valid_d[h][WIN_W'(emit_clear_k-1'b1)] = 1'b0;
    end

    if (release_ctx) begin
      skip_d[h] = 1'b0;
      halt_d[h] = 1'b0;
      err_valid_d[h] = 1'b0;
      entry_valid_d[h] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
      halt_q <= '0;
      err_valid_q <= '0;
      err_xfer_q <= '0;
      for (int unsigned c = 0; c < PRP_CTXS; c++) begin
        err_k_q[c] <= '0;
        entry_valid_q[c] <= '0;
      end
    end else if (clr_i) begin
      skip_q <= '0;
      halt_q <= '0;
      err_valid_q <= '0;
      err_xfer_q <= '0;
      for (int unsigned c = 0; c < PRP_CTXS; c++) begin
        err_k_q[c] <= '0;
        entry_valid_q[c] <= '0;
      end
    end else begin
      skip_q <= skip_d;
      halt_q <= halt_d;
      err_valid_q <= err_valid_d;
      err_xfer_q <= err_xfer_d;
      for (int unsigned c = 0; c < PRP_CTXS; c++) begin
        err_k_q[c] <= err_k_d[c];
        entry_valid_q[c] <= entry_valid_d[c];
      end
    end
  end

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = alloc || list_busy || sgl_busy || emit_busy;

  // A record waiting for tn_cmd does not count against idle. Dispatch stops
  // during a controller reset and leaves requests in their contexts until the
  // clear, so only list reads and steps we can still take ourselves matter.
  assign idle_o = list_idle && !list_busy && sgl_idle && !sgl_busy && !alloc
      && (!emit_busy || (emit_state_q == E_OUT) || (emit_state_q == E_SGL && sgl_present));

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(PrpcStable, prpc_valid_o, prpc_ready_i, prpc_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT(CountInRange, count_q <= (CTX_IDX_W + 1)'(PRP_CTXS), clk_i, rst_ni)
  `TN_ASSERT(CountMatchesRing, count_q == tail_q - head_q, clk_i, rst_ni)
  `TN_ASSERT_IMPL(RequestHasLength, prp_valid_i, prp_i.length != '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SkipMatchesHead, skip_valid_i && skip_ready_o, skip_i == tag_q[h], clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReleaseNotReading, release_ctx, !ctx_reading[h], clk_i, rst_ni)
  `TN_ASSERT_IMPL(SglRequestFromStart, prp_valid_i && prp_i.sgl, prp_i.offset == '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SglNeverMore, prpc_valid_o && emit_state_q != E_SGL, !prpc_o.more, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ChunkFitsTwoPages, emit_state_q == E_OUT && out_q.status == STATUS_OK,
                  (14'(out_q.seg0.len) + 14'(out_q.seg1.len)) <= 14'(PAGE_BYTES), clk_i, rst_ni)

endmodule
