// SGL record emitter
//
// The emitter walks the head SGL request's data blocks in order, starting at
// SGL1, and checks each descriptor as it reaches it. It cuts the blocks at
// 4 KiB boundaries of transfer offset and of host address and packs up to two
// pieces into a record, setting more on every record of a chunk but its last.
// A failed check ends the request with an error record in place of the chunk
// that needed the descriptor.
module tn_prp_sgl_emit
  import tn_pkg::*;
  import tn_prp_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clr_i,
    input  logic                     hrd_en_i,
    output logic                     busy_o,
    output logic                     present_o,
    input  logic                     active_i,
    input  tag_t                     tag_i,
    input  logic       [   XLEN_W:0] end_i,
    input  haddr_t                   sgl_addr_i,
    input  haddr_t                   sgl_word_i,
    input  logic                     skip_i,
    input  logic                     reading_i,
    input  logic       [SGL_WIN-1:0] head_valid_i,
    input  logic       [SGL_WIN-1:0] head_fault_i,
    output logic                     re_o,
    output sgl_slot_t                rslot_o,
    input  sgl_desc_t  [        1:0] pair_i,
    output logic                     clear_o,
    output sgl_slot_t                clear_slot_o,
    output logic                     halt_o,
    output sgl_pos_t                 pos_o,
    output logic                     rec_valid_o,
    input  logic                     rec_ready_i,
    output prp_chunk_t               rec_o,
    output logic                     release_o
);

  `include "tn_assert.svh"

  localparam int unsigned LEFT_W = PAGE_SHIFT + 1;
  localparam int unsigned REM_W = XLEN_W + 1;

  typedef logic [LEFT_W-1:0] left_t;

  typedef enum logic [2:0] {
    S_START,
    S_FETCH,
    S_DECODE,
    S_CUT,
    S_OUT,
    S_FINAL
  } emit_e;

  // Checks of one needed descriptor, the first failure giving the status. A
  // data block of length 0 that ends the list leaves the transfer short.
  function automatic status_t check(sgl_desc_t d, logic fault);
    if (fault) begin
      return ST_XFER;
    end
    if (!sgl_known(d.kind, d.subtype)) begin
      return ST_TYPE;
    end
    if (sgl_is_segment(d.kind)) begin
      if (!d.seg_end) begin
        return ST_COUNT;
      end
      if (d.in_last || !sgl_segment_ok(d.addr[3:0], d.len)) begin
        return ST_SEGMENT;
      end
      return STATUS_OK;
    end
    if (d.addr[1:0] != '0 || d.len[1:0] != '0 || (d.len == '0 && d.seg_end)) begin
      return ST_LENGTH;
    end
    return STATUS_OK;
  endfunction

  emit_e state_q, state_d;
  emit_e after_block;
  sgl_pos_t pos_q, pos_d;
  logic use_second_q, use_second_d;
  logic second_ok_q, second_ok_d;
  sgl_desc_t second_q;
  haddr_t blk_addr_q, blk_addr_d;
  logic [31:0] blk_left_q, blk_left_d;
  logic list_end_q, list_end_d;
  logic [REM_W-1:0] rem_q, rem_d;
  left_t chunk_left_q, chunk_left_d;
  logic rec_open_q, rec_open_d;
  status_t final_q, final_d;
  prp_chunk_t out_q, out_d;

  sgl_desc_t first;
  sgl_desc_t desc;
  sgl_slot_t slot;
  status_t first_status;
  status_t desc_status;
  logic starved;

  left_t blk_sat;
  left_t page_left;
  left_t piece;
  logic chunk_done;
  logic xfer_done;
  logic [REM_W-1:0] rem_after;
  logic [REM_W-1:0] rem_next_chunk;

  // SGL1 is the last descriptor of its own segment
  always_comb begin
    first = sgl_desc_t'({sgl_word_i, sgl_addr_i});
    first.seg_end = 1'b1;
    first.in_last = 1'b0;
  end

  assign slot = pos_q[SGL_WIN_W-1:0];
  assign desc = use_second_q ? second_q : pair_i[0];
  assign first_status = check(first, 1'b0);
  assign desc_status = check(desc, head_fault_i[slot]);

  // With host reads stopped, a descriptor that is not here once the context
  // has no read out will never come
  assign starved = !hrd_en_i && !reading_i;

  // Piece of the current block up to the next chunk, page or block end
  always_comb begin
    blk_sat = (blk_left_q >= PAGE_BYTES) ? left_t'(PAGE_BYTES) : left_t'(blk_left_q);
    page_left = left_t'(PAGE_BYTES) - left_t'(blk_addr_q[PAGE_SHIFT-1:0]);
    piece = blk_sat;
    if (chunk_left_q < piece) begin
      piece = chunk_left_q;
    end
    if (page_left < piece) begin
      piece = page_left;
    end
    chunk_done = (piece == chunk_left_q);
    xfer_done = chunk_done && (rem_q == REM_W'(chunk_left_q));
    rem_after = rem_q - REM_W'(piece);

    // What the next chunk holds depends only on the current chunk's size, so
    // it does not wait for the piece
    rem_next_chunk = rem_q - REM_W'(chunk_left_q);
  end

  // Once a block is used up, the list must go on or the transfer is short.
  // The final status is only read in S_FINAL, so the length status can be
  // loaded whichever way we go.
  always_comb begin
    after_block = use_second_q ? S_DECODE : S_FETCH;
    if (list_end_q) begin
      after_block = S_FINAL;
    end
  end

  always_comb begin
    state_d = state_q;
    pos_d = pos_q;
    use_second_d = use_second_q;
    second_ok_d = second_ok_q;
    blk_addr_d = blk_addr_q;
    blk_left_d = blk_left_q;
    list_end_d = list_end_q;
    rem_d = rem_q;
    chunk_left_d = chunk_left_q;
    rec_open_d = rec_open_q;
    final_d = final_q;
    out_d = out_q;
    re_o = 1'b0;
    clear_o = 1'b0;
    halt_o = 1'b0;
    release_o = 1'b0;
    busy_o = 1'b0;

    case (state_q)
      S_START: begin
        if (active_i) begin
          busy_o = 1'b1;
          rem_d = end_i;
          chunk_left_d = (end_i < REM_W'(PAGE_BYTES)) ? left_t'(end_i) : left_t'(PAGE_BYTES);
          rec_open_d = 1'b0;
          use_second_d = 1'b0;
          pos_d = '0;
          final_d = first_status;
          blk_addr_d = first.addr;
          blk_left_d = first.len;
          list_end_d = !sgl_is_segment(first.kind);
          if (skip_i) begin
            final_d = STATUS_OK;
            state_d = S_FINAL;
          end else if (first_status != STATUS_OK) begin
            state_d = S_FINAL;
          end else if (sgl_is_segment(first.kind)) begin
            state_d = S_FETCH;
          end else begin
            state_d = S_CUT;
          end
        end
      end

      S_FETCH: begin
        if (skip_i) begin
          busy_o  = 1'b1;
          final_d = STATUS_OK;
          state_d = S_FINAL;
        end else if (head_valid_i[slot]) begin
          busy_o = 1'b1;
          re_o = 1'b1;
          second_ok_d = head_valid_i[slot+1'b1];
          use_second_d = 1'b0;
          state_d = S_DECODE;
        end else if (starved) begin
          busy_o  = 1'b1;
          final_d = ST_INTERNAL;
          state_d = S_FINAL;
        end
      end

      S_DECODE: begin
        busy_o = 1'b1;
        clear_o = 1'b1;
        pos_d = pos_q + 1'b1;
        use_second_d = !use_second_q && second_ok_q;
        state_d = (!use_second_q && second_ok_q) ? S_DECODE : S_FETCH;
        final_d = desc_status;
        blk_addr_d = desc.addr;
        blk_left_d = desc.len;
        list_end_d = desc.seg_end;
        if (desc_status != STATUS_OK) begin
          state_d = S_FINAL;
        end else if (!sgl_is_segment(desc.kind) && desc.len != '0) begin
          state_d = S_CUT;
        end
      end

      S_CUT: begin
        busy_o = 1'b1;
        if (!rec_open_q) begin
          out_d.seg0 = '{addr: blk_addr_q, len: seglen_t'(piece)};
          out_d.seg1 = '0;
        end else begin
          out_d.seg1 = '{addr: blk_addr_q, len: seglen_t'(piece)};
        end
        out_d.tag = tag_i;
        out_d.status = STATUS_OK;
        out_d.last = xfer_done;
        out_d.more = !chunk_done;
        blk_addr_d = blk_addr_q + HADDR_W'(piece);
        blk_left_d = blk_left_q - 32'(piece);
        rem_d = rem_after;
        chunk_left_d = chunk_left_q - piece;
        if (chunk_done) begin
          chunk_left_d = (rem_next_chunk < REM_W'(PAGE_BYTES)) ? left_t'(rem_next_chunk)
              : left_t'(PAGE_BYTES);
        end
        if (chunk_done || rec_open_q) begin
          rec_open_d = 1'b0;
          halt_o = xfer_done;
          state_d = S_OUT;
        end else begin
          rec_open_d = 1'b1;
          if (blk_left_q != 32'(piece)) begin
            state_d = S_CUT;
          end else begin
            state_d = after_block;
            final_d = ST_LENGTH;
          end
        end
      end

      S_OUT: begin
        busy_o = rec_valid_o;
        if (rec_valid_o && rec_ready_i) begin
          if (out_q.last) begin
            release_o = 1'b1;
            pos_d = '0;
            state_d = S_START;
          end else if (skip_i) begin
            final_d = STATUS_OK;
            state_d = S_FINAL;
          end else if (blk_left_q != '0) begin
            state_d = S_CUT;
          end else begin
            state_d = after_block;
            final_d = ST_LENGTH;
          end
        end
      end

      S_FINAL: begin
        if (!reading_i) begin
          busy_o = 1'b1;
          out_d.tag = tag_i;
          out_d.seg0 = '0;
          out_d.seg1 = '0;
          out_d.status = final_q;
          out_d.last = 1'b1;
          out_d.more = 1'b0;
          state_d = S_OUT;
        end
      end

      default: state_d = S_START;
    endcase

    // A request that ends early stops its segment reads
    if (state_d == S_FINAL && state_q != S_FINAL) begin
      halt_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_START;
      pos_q <= '0;
      use_second_q <= 1'b0;
    end else if (clr_i) begin
      state_q <= S_START;
      pos_q <= '0;
      use_second_q <= 1'b0;
    end else begin
      state_q <= state_d;
      pos_q <= pos_d;
      use_second_q <= use_second_d;
    end
  end

  always_ff @(posedge clk_i) begin
    second_ok_q <= second_ok_d;
    blk_addr_q <= blk_addr_d;
    blk_left_q <= blk_left_d;
    list_end_q <= list_end_d;
    rem_q <= rem_d;
    chunk_left_q <= chunk_left_d;
    rec_open_q <= rec_open_d;
    final_q <= final_d;
    out_q <= out_d;
    if (state_q == S_DECODE && !use_second_q) begin
      second_q <= pair_i[1];
    end
  end

  // The final record of a request waits for its last segment read
  assign rec_valid_o = (state_q == S_OUT) && (!out_q.last || !reading_i);
  assign rec_o = out_q;
  assign present_o = (state_q == S_OUT);
  assign rslot_o = slot;
  assign clear_slot_o = slot;
  assign pos_o = pos_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_IMPL(EmitOnlyWhenActive, state_q != S_START, active_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(RecordFitsChunk, rec_valid_o && out_q.status == STATUS_OK,
                  (14'(out_q.seg0.len) + 14'(out_q.seg1.len)) <= 14'(PAGE_BYTES), clk_i, rst_ni)
  `TN_ASSERT_IMPL(SegmentInHostPage, rec_valid_o && out_q.seg0.len != '0,
                  (14'(out_q.seg0.addr[PAGE_SHIFT-1:0]) + 14'(out_q.seg0.len)) <= 14'(PAGE_BYTES),
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(MoreNotLast, rec_valid_o, !(out_q.more && out_q.last), clk_i, rst_ni)
  `TN_ASSERT_IMPL(ErrorEndsRequest, rec_valid_o && out_q.status != STATUS_OK, out_q.last, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(PieceNotEmpty, state_q == S_CUT, piece != '0, clk_i, rst_ni)

  // Coverage
  `TN_COVER(EmitRecordWithMore, rec_valid_o && rec_ready_i && out_q.more, clk_i, rst_ni)
  `TN_COVER(EmitDescriptorError, rec_valid_o && rec_ready_i && ((out_q.status.sc == SC_SGL_TYPE_INVALID)
            || (out_q.status.sc == SC_SGL_COUNT_INVALID) || (out_q.status.sc == SC_SGL_SEG_INVALID)
            || (out_q.status.sc == SC_SGL_LENGTH_INVALID)), clk_i, rst_ni)

endmodule
