// Chunk dispatch
//
// Works through the jobs in order and splits each into 4 KiB chunks. A data
// chunk takes a free slot, and each of its PRP records goes to tn_dma as one
// piece, back to back. A read chunk goes to the back end once tn_dma has its
// last piece. A command that fails or is aborted stops before its next chunk,
// abandons the rest of its PRP request and trims its chunk total, and a chunk
// cut short by an error record or a dispatch stop is ended with a closing
// piece. An abort that finds chunks already sent also asks for a cancel-one.
module tn_cmd_disp
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clr_i,
    input  logic                                 dispatch_en_i,
    input  logic        [BADDR_W-PAGE_SHIFT-1:0] slot_page_i,
    // Jobs in order
    input  logic                                 job_valid_i,
    output logic                                 job_ready_o,
    input  job_t                                 job_i,
    // PRP records
    input  logic                                 prpc_valid_i,
    output logic                                 prpc_ready_o,
    input  prp_chunk_t                           prpc_i,
    output logic                                 prp_skip_valid_o,
    input  logic                                 prp_skip_ready_i,
    output tag_t                                 prp_skip_o,
    // Slots
    input  logic                                 slot_avail_i,
    input  slot_t                                slot_i,
    output logic                                 slot_take_o,
    output logic                                 swr_valid_o,
    output slot_t                                swr_slot_o,
    output slot_rec_t                            swr_rec_o,
    // Data mover and back end
    output logic                                 dmac_valid_o,
    input  logic                                 dmac_ready_i,
    output dma_chunk_t                           dmac_o,
    output logic                                 desc_valid_o,
    input  logic                                 desc_ready_i,
    output be_desc_t                             desc_o,
    output logic                                 dgo_valid_o,
    input  logic                                 dgo_ready_i,
    output dma_go_t                              dgo_o,
    // Progress
    output logic                                 op_valid_o,
    input  logic                                 op_ready_i,
    output prog_op_t                             op_o,
    input  logic                                 fail_valid_i,
    input  tag_t                                 fail_tag_i,
    // Firmware transfer failed in PRP translation
    output logic                                 xdone_valid_o,
    input  logic                                 xdone_ready_i,
    output xfer_done_t                           xdone_o,
    // Abort
    input  abort_slot_t [       ABORT_SLOTS-1:0] abort_slots_i,
    input  logic        [       ABORT_SLOTS-1:0] abort_open_i,
    output logic                                 hit_valid_o,
    output abort_hit_t                           hit_o,
    output logic                                 cancel_valid_o,
    input  logic                                 cancel_ready_i,
    output tag_t                                 cancel_o,
    output logic                                 busy_o,
    output logic                                 idle_o
);

  `include "tn_assert.svh"

  typedef enum logic [2:0] {
    C_IDLE  = 3'd0,
    C_SET   = 3'd1,
    C_RUN   = 3'd2,
    C_SKIP  = 3'd3,
    C_DRAIN = 3'd4,
    C_STOP  = 3'd5,
    C_CLOSE = 3'd6
  } cstate_e;

  cstate_e state_q, state_d;
  cstate_e close_next_q, close_next_d;
  chunk_t chunk_q;
  logic   closed_q;
  logic   failed_q;
  status_t stop_status_q, stop_status_d;
  logic [ABORT_SLOTS-1:0] match_q, match_now;
  logic hit_any;

  logic io_job;
  logic data_job;
  logic no_data_job;
  logic last;
  logic record_ok;
  logic out_free;
  logic issue;
  logic chunk_start;
  logic chunk_end;
  logic chunk_stops;
  logic close;
  logic pop;
  logic hit_pulse;
  logic abort_now;
  logic cancel_q;
  logic cancel_load;

  logic dmac_valid_q, desc_valid_q, dgo_valid_q;
  dma_chunk_t dmac_q;
  be_desc_t desc_q;
  dma_go_t dgo_q;
  logic load_dmac, load_desc, load_dgo;
  be_desc_t desc_d;

  // Chunk part way in: its slot and the bytes of the pieces sent so far
  logic piece_open_q;
  slot_t piece_slot_q;
  logic [PAGE_SHIFT-1:0] piece_bytes_q;
  slot_t chunk_slot;
  logic [SEGLEN_W:0] record_bytes;

  logic [15:0] chunk_offset;
  logic [16:0] lba_low;
  logic [63:0] chunk_lba;
  logic [63:0] job_slba;
  logic [15:0] chunk_nlb;
  slot_kind_e slot_kind;
  logic chunk_h2c;

  assign io_job = (job_i.kind != K_FW);
  assign data_job = (job_i.kind == K_READ) || (job_i.kind == K_WRITE) || (job_i.kind == K_DSM)
      || (job_i.kind == K_FW);
  assign no_data_job = (job_i.kind == K_FLUSH) || (job_i.kind == K_WZ);
  assign last = (chunk_q == job_i.last_chunk);
  assign record_ok = status_is_ok(prpc_i.status);
  assign chunk_start = !piece_open_q;
  assign chunk_end = !prpc_i.more;
  assign chunk_slot = chunk_start ? slot_i : piece_slot_q;
  assign record_bytes = (SEGLEN_W + 1)'(prpc_i.seg0.len) + (SEGLEN_W + 1)'(prpc_i.seg1.len);

  // ------------------------------------------------------------------
  // Abort match, registered from the job at the head
  // ------------------------------------------------------------------
  assign match_now = abort_match(
      abort_slots_i, abort_open_i, job_i.sqid, job_i.cid, job_i.seq
  ) & {ABORT_SLOTS{job_valid_i && io_job}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (clr_i) begin
      match_q <= '0;
    end else begin
      match_q <= match_now;
    end
  end

  assign hit_any = ((match_q & abort_open_i) != '0);
  assign abort_now = hit_any && !failed_q;

  // ------------------------------------------------------------------
  // Chunk fields
  // ------------------------------------------------------------------
  // Chunk k starts 4096 bytes in, which is 8k blocks of 512 bytes
  assign chunk_offset = job_i.bs4k ? 16'(chunk_q) : {4'd0, chunk_q, 3'd0};
  assign lba_low = {1'b0, job_i.slba_lo} + {1'b0, chunk_offset};
  assign chunk_lba = {lba_low[16] ? job_i.slba_hi_inc : job_i.slba_hi, lba_low[15:0]};
  assign job_slba = {job_i.slba_hi, job_i.slba_lo};

  always_comb begin
    if (job_i.kind == K_DSM) begin
      chunk_nlb = job_i.nlb;
    end else if (job_i.bs4k) begin
      chunk_nlb = '0;
    end else if (last) begin
      chunk_nlb = {13'd0, job_i.nlb[2:0]};
    end else begin
      chunk_nlb = 16'd7;
    end
  end

  always_comb begin
    slot_kind = job_i.h2c ? SK_FW_H2C : SK_FW_C2H;
    case (job_i.kind)
      K_READ: slot_kind = SK_READ;
      K_WRITE: slot_kind = SK_WRITE;
      K_DSM: slot_kind = SK_DSM;
      K_FLUSH, K_WZ, K_FW: ;
      default: ;
    endcase
  end

  assign chunk_h2c = (job_i.kind == K_FW) ? job_i.h2c : (job_i.kind != K_READ);

  // ------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------
  // Outputs leave one at a time: a descriptor or a dgo waits until tn_dma
  // has taken the chunk, so tn_dma never sees a move for a slot it does not
  // know yet.
  assign out_free = (!dmac_valid_q || dmac_ready_i)
      && (!desc_valid_q || (desc_valid_o && desc_ready_i))
      && (!dgo_valid_q || (dgo_valid_o && dgo_ready_i));

  // Failures and Abort are looked at only between chunks, so a chunk is
  // never cut between pieces by them
  assign chunk_stops = chunk_start && io_job && (failed_q || hit_any);

  assign issue = (state_q == C_RUN) && data_job && !chunk_stops && prpc_valid_i && record_ok
      && dispatch_en_i && (slot_avail_i || !chunk_start) && out_free;

  assign close = (state_q == C_CLOSE) && out_free;

  always_comb begin
    state_d = state_q;
    close_next_d = close_next_q;
    stop_status_d = stop_status_q;
    pop = 1'b0;
    hit_pulse = 1'b0;
    cancel_load = 1'b0;
    load_desc = 1'b0;
    prpc_ready_o = 1'b0;
    op_valid_o = 1'b0;
    op_o = '{op: OP_SET, tag: job_i.tag, status: STATUS_OK, total: '0, seq: job_i.seq};
    xdone_valid_o = 1'b0;

    case (state_q)
      C_IDLE: begin
        if (job_valid_i) begin
          state_d = C_SET;
        end
      end

      C_SET: begin
        if (!io_job) begin
          state_d = C_RUN;
        end else begin
          op_valid_o = 1'b1;
          if (no_data_job) begin
            op_o.total  = hit_any ? '0 : TOTAL_W'(1);
            op_o.status = hit_any ? ST_ABORT : STATUS_OK;
          end else begin
            op_o.total = TOTAL_W'(job_i.last_chunk) + 1'b1;
          end
          if (op_ready_i) begin
            if (no_data_job && hit_any) begin
              hit_pulse = 1'b1;
              pop = 1'b1;
              state_d = C_IDLE;
            end else begin
              state_d = C_RUN;
            end
          end
        end
      end

      C_RUN: begin
        if (piece_open_q && prpc_valid_i && !record_ok) begin
          prpc_ready_o = 1'b1;
          stop_status_d = prpc_i.status;
          close_next_d = C_STOP;
          state_d = C_CLOSE;
        end else if (piece_open_q && !dispatch_en_i) begin
          // tn_prp starts no host read after the stop, so the rest of the
          // chunk may never come. We close it now and drop its records.
          stop_status_d = ST_INTERNAL;
          close_next_d = C_SKIP;
          state_d = C_CLOSE;
        end else if (io_job && abort_now && chunk_start && (chunk_q != '0)) begin
          // Chunks may be at the back end. The status goes in first, so the
          // answers of cancelled chunks cannot replace it, and the total
          // stays above what was dispatched until the cancel has been taken.
          op_valid_o = 1'b1;
          op_o.op = OP_STOP;
          op_o.total = TOTAL_W'(job_i.last_chunk) + 1'b1;
          op_o.status = ST_ABORT;
          if (op_ready_i) begin
            hit_pulse = 1'b1;
            cancel_load = 1'b1;
            stop_status_d = ST_ABORT;
            state_d = C_SKIP;
          end
        end else if (chunk_stops) begin
          hit_pulse = abort_now;
          stop_status_d = abort_now ? ST_ABORT : STATUS_OK;
          state_d = no_data_job ? C_STOP : C_SKIP;
        end else if (no_data_job) begin
          if (dispatch_en_i && out_free) begin
            load_desc = 1'b1;
            pop = 1'b1;
            state_d = C_IDLE;
          end
        end else if (prpc_valid_i && !record_ok) begin
          // A record with a bad status is the last one of its request
          if (io_job) begin
            prpc_ready_o = 1'b1;
            stop_status_d = prpc_i.status;
            state_d = C_STOP;
          end else begin
            xdone_valid_o = 1'b1;
            if (xdone_ready_i) begin
              prpc_ready_o = 1'b1;
              pop = 1'b1;
              state_d = C_IDLE;
            end
          end
        end else if (issue) begin
          prpc_ready_o = 1'b1;
          load_desc = (job_i.kind == K_READ) && chunk_end;
          if (last && chunk_end) begin
            pop = 1'b1;
            state_d = C_IDLE;
          end
        end
      end

      C_CLOSE: begin
        if (close) begin
          state_d = close_next_q;
        end
      end

      C_SKIP: begin
        if (prp_skip_ready_i) begin
          state_d = C_DRAIN;
        end
      end

      C_DRAIN: begin
        prpc_ready_o = 1'b1;
        if (prpc_valid_i && (prpc_i.last || !record_ok)) begin
          state_d = C_STOP;
        end
      end

      C_STOP: begin
        op_valid_o = !cancel_q;
        op_o.op = OP_STOP;
        op_o.total = TOTAL_W'(chunk_q) + TOTAL_W'(closed_q);
        op_o.status = stop_status_q;
        if (op_ready_i && !cancel_q) begin
          pop = 1'b1;
          state_d = C_IDLE;
        end
      end

      default: state_d = C_IDLE;
    endcase
  end

  assign job_ready_o = pop;
  assign prp_skip_valid_o = (state_q == C_SKIP);
  assign prp_skip_o = job_i.tag;
  assign xdone_o = '{tag: job_i.tag, error: 1'b1, seq: job_i.xfer_seq};
  assign hit_valid_o = hit_pulse;
  assign hit_o = first_hit(match_q & abort_open_i);

  // Cancel-one follows the command's last descriptor from this sequencer,
  // and the trimming STOP waits for it, so the tag cannot be reused first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q <= 1'b0;
    end else if (clr_i) begin
      cancel_q <= 1'b0;
    end else if (cancel_load) begin
      cancel_q <= 1'b1;
    end else if (cancel_valid_o && cancel_ready_i) begin
      cancel_q <= 1'b0;
    end
  end

  assign cancel_valid_o = cancel_q && !desc_valid_q;
  assign cancel_o = job_i.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= C_IDLE;
      close_next_q  <= C_STOP;
      chunk_q       <= '0;
      closed_q      <= 1'b0;
      failed_q      <= 1'b0;
      stop_status_q <= STATUS_OK;
      piece_open_q  <= 1'b0;
      piece_slot_q  <= '0;
      piece_bytes_q <= '0;
    end else if (clr_i) begin
      state_q       <= C_IDLE;
      close_next_q  <= C_STOP;
      chunk_q       <= '0;
      closed_q      <= 1'b0;
      failed_q      <= 1'b0;
      stop_status_q <= STATUS_OK;
      piece_open_q  <= 1'b0;
      piece_slot_q  <= '0;
      piece_bytes_q <= '0;
    end else begin
      state_q       <= state_d;
      close_next_q  <= close_next_d;
      stop_status_q <= stop_status_d;

      if (issue) begin
        piece_open_q  <= !chunk_end;
        piece_slot_q  <= chunk_slot;
        piece_bytes_q <= chunk_end ? '0 : piece_bytes_q + PAGE_SHIFT'(record_bytes);
      end else if (close) begin
        piece_open_q  <= 1'b0;
        piece_bytes_q <= '0;
      end

      if (state_q == C_IDLE) begin
        chunk_q  <= '0;
        closed_q <= 1'b0;
        failed_q <= 1'b0;
      end else begin
        if (issue && chunk_end) begin
          chunk_q <= chunk_q + 1'b1;
        end
        if (close) begin
          closed_q <= 1'b1;
        end
        if (fail_valid_i && (fail_tag_i == job_i.tag) && io_job) begin
          failed_q <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Output registers
  // ------------------------------------------------------------------
  // A closed read chunk never reaches the back end, so its slot is dropped
  assign load_dmac = issue || close;
  assign load_dgo = (issue && chunk_end && (slot_kind == SK_FW_C2H)) || (close && !chunk_h2c);
  assign slot_take_o = issue && chunk_start;

  always_comb begin
    desc_d = '{
        tag: job_i.tag,
        chunk: chunk_q,
        slot: chunk_slot,
        op: BE_READ,
        all_ns: 1'b0,
        ns: job_i.ns,
        lba: chunk_lba,
        nlb: chunk_nlb,
        fua: job_i.fua
    };
    if (no_data_job) begin
      desc_d = no_data_desc(job_i.tag, job_i.kind, job_i.all_ns, job_i.ns, job_slba, job_i.nlb,
                            job_i.fua);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dmac_valid_q <= 1'b0;
      desc_valid_q <= 1'b0;
      dgo_valid_q  <= 1'b0;
    end else if (clr_i) begin
      dmac_valid_q <= 1'b0;
      desc_valid_q <= 1'b0;
      dgo_valid_q  <= 1'b0;
    end else begin
      if (load_dmac) begin
        dmac_valid_q <= 1'b1;
      end else if (dmac_ready_i) begin
        dmac_valid_q <= 1'b0;
      end
      if (load_desc) begin
        desc_valid_q <= 1'b1;
      end else if (desc_valid_o && desc_ready_i) begin
        desc_valid_q <= 1'b0;
      end
      if (load_dgo) begin
        dgo_valid_q <= 1'b1;
      end else if (dgo_valid_o && dgo_ready_i) begin
        dgo_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_dmac) begin
      dmac_q.slot <= chunk_slot;
      dmac_q.tag <= job_i.tag;
      dmac_q.chunk <= chunk_q;
      dmac_q.h2c <= chunk_h2c;
      dmac_q.seg0 <= close ? '0 : prpc_i.seg0;
      dmac_q.seg1 <= close ? '0 : prpc_i.seg1;
      dmac_q.more <= issue && !chunk_end;
      dmac_q.status <= close ? stop_status_q : STATUS_OK;
      dmac_q.buf_addr <= (job_i.kind == K_FW) ? job_i.buf_addr
          : {slot_page_i + (BADDR_W - PAGE_SHIFT)'(chunk_slot), piece_bytes_q};
    end
    if (load_desc) begin
      desc_q <= desc_d;
    end
    if (load_dgo) begin
      dgo_q <= '{slot: chunk_slot, drop: close};
    end
  end

  assign dmac_valid_o = dmac_valid_q;
  assign dmac_o = dmac_q;
  assign desc_valid_o = desc_valid_q && !dmac_valid_q;
  assign desc_o = desc_q;
  assign dgo_valid_o = dgo_valid_q && !dmac_valid_q;
  assign dgo_o = dgo_q;

  // Slot record for the response path, written with the chunk's last piece.
  // A closed chunk keeps its error status there for the DONE at its drop.
  assign swr_valid_o = (issue && chunk_end) || close;
  assign swr_slot_o = chunk_slot;
  assign swr_rec_o = '{
          tag: job_i.tag,
          chunk: chunk_q,
          kind: slot_kind,
          ns: job_i.ns,
          lba: chunk_lba,
          nlb: chunk_nlb,
          fua: job_i.fua,
          xfer_seq: job_i.xfer_seq,
          status: close ? stop_status_q : STATUS_OK
      };

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  logic waits_for_input;

  // Waiting only on a PRP record or a slot is not work of our own
  assign waits_for_input = (state_q == C_RUN) && data_job && !chunk_stops
      && (piece_open_q ? (dispatch_en_i && !prpc_valid_i)
      : (!prpc_valid_i || (record_ok && !slot_avail_i)));

  assign busy_o = dmac_valid_q || desc_valid_q || dgo_valid_q || cancel_q
      || ((state_q == C_IDLE) && job_valid_i)
      || ((state_q != C_IDLE) && (state_q != C_DRAIN) && !waits_for_input)
      || ((state_q == C_DRAIN) && prpc_valid_i)
      || ((state_q != C_IDLE) && (abort_open_i != '0));

  assign idle_o = !dmac_valid_q && !desc_valid_q && !dgo_valid_q && !piece_open_q
      && (state_q != C_SKIP) && (state_q != C_DRAIN) && (state_q != C_STOP)
      && (state_q != C_CLOSE);

  // Checks
  `TN_ASSERT_HANDSHAKE(DispDmacStable, dmac_valid_o, dmac_ready_i, dmac_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DispDescStable, desc_valid_o, desc_ready_i, desc_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DispDgoStable, dgo_valid_o, dgo_ready_i, dgo_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DispSkipStable, prp_skip_valid_o, prp_skip_ready_i, prp_skip_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_IMPL(DispJobPresent, state_q != C_IDLE, job_valid_i, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispRecordTag, prpc_valid_i && prpc_ready_o, prpc_i.tag == job_i.tag, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(DispRecordLast, issue, prpc_i.last == (last && chunk_end), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispFirmwareOnePiece, issue && !io_job, chunk_end && chunk_start, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispPieceInSlot, issue && io_job,
                  32'(piece_bytes_q) + 32'(record_bytes) <= (1 << PAGE_SHIFT), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispCloseOpen, state_q == C_CLOSE, piece_open_q && io_job, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispRecordExpected, prpc_valid_i && prpc_ready_o, data_job, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispOneOutput, load_dmac || load_desc || load_dgo, out_free, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(DispCancelStable, cancel_valid_o, cancel_ready_i, cancel_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_IMPL(DispCancelOwnCommand, cancel_q,
                  (state_q == C_SKIP) || (state_q == C_DRAIN) || (state_q == C_STOP), clk_i, rst_ni)
  `TN_ASSERT_IMPL(DispChunkInRange, state_q != C_IDLE, chunk_q <= job_i.last_chunk, clk_i, rst_ni)

  // Coverage
  `TN_COVER(DispClosingPiece, dmac_valid_o && dmac_ready_i && !status_is_ok(dmac_o.status), clk_i,
            rst_ni)
  `TN_COVER(DispClosedChunkDropped, dgo_valid_o && dgo_ready_i && dgo_o.drop, clk_i, rst_ni)

endmodule
