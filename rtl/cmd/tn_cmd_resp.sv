// Back-end responses and data-mover events
//
// A back-end response is matched to its slot by the echoed slot number and
// handled in the cycle it arrives: a good read starts the slot-to-host move,
// a failed read or one after dispatch stopped has its slot dropped in tn_dma,
// and anything else frees the slot and counts the chunk done. A data-mover
// event reads the slot record and either sends the write descriptor of a
// filled slot, finishes a chunk, or reports a firmware transfer done.
module tn_cmd_resp
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    input  logic       ret_i,
    input  logic       dispatch_en_i,
    // Slot records from dispatch
    input  logic       swr_valid_i,
    // Small builds have fewer slots than the slot width
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t      swr_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_rec_t  swr_rec_i,
    // Back end
    input  logic       be_rsp_valid_i,
    output logic       be_rsp_ready_o,
    input  be_rsp_t    be_rsp_i,
    output logic       desc_valid_o,
    input  logic       desc_ready_i,
    output be_desc_t   desc_o,
    // Data mover
    input  logic       devt_valid_i,
    output logic       devt_ready_o,
    input  dma_evt_t   devt_i,
    output logic       dgo_valid_o,
    input  logic       dgo_ready_i,
    output dma_go_t    dgo_o,
    // Slot free list
    output logic       free_valid_o,
    output slot_t      free_slot_o,
    // Progress
    output logic       op_valid_o,
    input  logic       op_ready_i,
    output prog_op_t   op_o,
    // Firmware transfer done
    output logic       xdone_valid_o,
    input  logic       xdone_ready_i,
    output xfer_done_t xdone_o,
    output logic       busy_o
);

  `include "tn_assert.svh"

  // Response input register
  logic                       rsp_valid;
  // The slot names the chunk, so the echoed chunk number is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  be_rsp_t                    rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       rsp_ready;
  logic      [           1:0] rsp_count;

  // Per-slot state seen by the response path
  logic      [ NUM_SLOTS-1:0] at_be_q;
  logic      [ NUM_SLOTS-1:0] is_read_q;
  tag_t                       slot_tag_q       [NUM_SLOTS];

  // Response path
  logic      [SLOT_IDX_W-1:0] rsp_idx;
  logic                       rsp_in_range;
  logic                       rsp_slot_chunk;
  logic                       rsp_read_ok;
  logic                       rsp_read_drop;
  logic                       rsp_wants_dgo;
  logic                       dgo_free;
  logic                       rsp_fire;
  logic                       rsp_free;
  logic                       rsp_op;
  status_t                    rsp_status;

  // Event path
  logic                       event_valid_q;
  slot_t                      event_slot_q;
  status_t                    event_status_q;
  logic                       event_h2c_q;
  logic                       event_drop_q;
  slot_rec_t                  rec;
  logic                       event_ok;
  logic                       event_desc;
  logic                       event_xfer;
  logic                       event_go;
  logic                       event_slot_clear;

  logic                       dgo_valid_q;
  dma_go_t                    dgo_q;
  logic                       desc_valid_q;
  be_desc_t                   desc_q;

  // ------------------------------------------------------------------
  // Back-end response
  // ------------------------------------------------------------------
  // A two-entry FIFO at the port keeps be_rsp_ready_o free of any path from
  // the response payload.
  tn_fifo #(
      .WIDTH($bits(be_rsp_t)),
      .DEPTH(2)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (be_rsp_valid_i),
      .in_ready_o (be_rsp_ready_o),
      .in_data_i  (be_rsp_i),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp_ready),
      .out_data_o (rsp),
      .count_o    (rsp_count)
  );

  assign rsp_idx = rsp.slot[SLOT_IDX_W-1:0];
  assign rsp_in_range = (32'(rsp.slot) < NUM_SLOTS);

  // Flush and Write Zeroes carry slot 0, which may belong to another tag
  assign rsp_slot_chunk = rsp_in_range && at_be_q[rsp_idx] && (slot_tag_q[rsp_idx] == rsp.tag);
  assign rsp_read_ok = rsp_slot_chunk && is_read_q[rsp_idx] && status_is_ok(rsp.status);

  // A read slot that gets no move is dropped in tn_dma. Its chunk is done
  // only when tn_dma reports the drop, so the command cannot finish while
  // tn_dma still holds the slot, and the status goes in now as a FAIL. With
  // dispatch stopped we skip the host move and fail the read chunk.
  assign rsp_read_drop = rsp_slot_chunk && is_read_q[rsp_idx] && !(rsp_read_ok && dispatch_en_i);
  assign rsp_wants_dgo = rsp_slot_chunk && is_read_q[rsp_idx];
  assign rsp_status = (rsp_read_ok && !dispatch_en_i) ? ST_INTERNAL : rsp.status;
  assign dgo_free = !dgo_valid_q || dgo_ready_i;

  assign rsp_ready = rsp_wants_dgo ? (dgo_free && (!rsp_read_drop || op_ready_i)) : op_ready_i;
  assign rsp_fire = rsp_valid && rsp_ready;
  assign rsp_op = rsp_valid && (rsp_wants_dgo ? (rsp_read_drop && dgo_free) : 1'b1);
  assign rsp_free = rsp_fire && rsp_slot_chunk && !rsp_wants_dgo;

  // ------------------------------------------------------------------
  // Data-mover event
  // ------------------------------------------------------------------
  tn_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(slot_rec_t))
  ) u_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (swr_valid_i),
      .waddr_i(swr_slot_i[SLOT_IDX_W-1:0]),
      .wdata_i(swr_rec_i),
      .re_i   (devt_valid_i && devt_ready_o),
      .raddr_i(devt_i.slot[SLOT_IDX_W-1:0]),
      .rdata_o(rec)
  );

  assign event_ok = status_is_ok(event_status_q);
  assign event_desc = ((rec.kind == SK_WRITE) || (rec.kind == SK_DSM)) && event_ok && dispatch_en_i;
  assign event_xfer = (rec.kind == SK_FW_H2C) || (rec.kind == SK_FW_C2H);

  // The response path has the free port and the progress port first
  always_comb begin
    event_go = 1'b0;
    if (event_valid_q) begin
      if (event_desc) begin
        event_go = !desc_valid_q || desc_ready_i;
      end else if (event_xfer) begin
        event_go = !rsp_free && xdone_ready_i;
      end else begin
        event_go = !rsp_free && !rsp_op && op_ready_i;
      end
    end
  end

  assign devt_ready_o = !event_valid_q || event_go;
  assign event_slot_clear = event_go && !event_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else if (clr_i) begin
      event_valid_q <= 1'b0;
    end else if (devt_ready_o) begin
      event_valid_q <= devt_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (devt_valid_i && devt_ready_o) begin
      event_slot_q   <= devt_i.slot;
      event_status_q <= devt_i.status;
      event_h2c_q    <= devt_i.h2c;
      event_drop_q   <= devt_i.drop;
    end
  end

  // ------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------
  assign free_valid_o = rsp_free || event_slot_clear;
  assign free_slot_o  = rsp_free ? rsp.slot : event_slot_q;

  always_comb begin
    op_valid_o = 1'b0;
    op_o = '{op: OP_DONE, tag: rsp.tag, status: rsp_status, total: '0, seq: '0};
    if (rsp_op) begin
      op_valid_o = 1'b1;
      if (rsp_read_drop) begin
        op_o.op = OP_FAIL;
      end
    end else if (event_valid_q && !event_desc && !event_xfer && !rsp_free) begin
      op_valid_o = 1'b1;
      op_o.tag = rec.tag;
      op_o.status = event_ok ? ST_INTERNAL : event_status_q;
      if (event_drop_q) begin
        op_o.status = rec.status;
      end else if (rec.kind == SK_READ) begin
        op_o.status = event_status_q;
      end
    end
  end

  assign xdone_valid_o = event_valid_q && event_xfer && !rsp_free;
  assign xdone_o = '{tag: rec.tag, error: !event_ok, seq: rec.xfer_seq};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dgo_valid_q  <= 1'b0;
      desc_valid_q <= 1'b0;
    end else if (clr_i) begin
      dgo_valid_q  <= 1'b0;
      desc_valid_q <= 1'b0;
    end else begin
      if (rsp_fire && rsp_wants_dgo) begin
        dgo_valid_q <= 1'b1;
      end else if (dgo_ready_i) begin
        dgo_valid_q <= 1'b0;
      end
      if (event_go && event_desc) begin
        desc_valid_q <= 1'b1;
      end else if (desc_ready_i) begin
        desc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire && rsp_wants_dgo) begin
      dgo_q <= '{slot: rsp.slot, drop: rsp_read_drop};
    end
    if (event_go && event_desc) begin
      desc_q.tag    <= rec.tag;
      desc_q.chunk  <= rec.chunk;
      desc_q.slot   <= event_slot_q;
      desc_q.op     <= (rec.kind == SK_DSM) ? BE_DSM : BE_WRITE;
      desc_q.all_ns <= 1'b0;
      desc_q.ns     <= rec.ns;
      desc_q.lba    <= rec.lba;
      desc_q.nlb    <= rec.nlb;
      desc_q.fua    <= rec.fua;
    end
  end

  assign dgo_valid_o = dgo_valid_q;
  assign dgo_o = dgo_q;
  assign desc_valid_o = desc_valid_q;
  assign desc_o = desc_q;

  // ------------------------------------------------------------------
  // Slot state
  // ------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_be_q <= '0;
    end else if (clr_i) begin
      at_be_q <= '0;
    end else begin
      if (swr_valid_i) begin
        at_be_q[swr_slot_i[SLOT_IDX_W-1:0]] <= (swr_rec_i.kind == SK_READ) &&
            status_is_ok(swr_rec_i.status);
      end
      if (event_go && event_desc) begin
        at_be_q[event_slot_q[SLOT_IDX_W-1:0]] <= 1'b1;
      end
      if (rsp_fire && rsp_slot_chunk) begin
        at_be_q[rsp_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (swr_valid_i) begin
      is_read_q[swr_slot_i[SLOT_IDX_W-1:0]]  <= (swr_rec_i.kind == SK_READ);
      slot_tag_q[swr_slot_i[SLOT_IDX_W-1:0]] <= swr_rec_i.tag;
    end
  end

  assign busy_o = event_valid_q || dgo_valid_q || desc_valid_q || (rsp_count != '0);

  // Checks
  `TN_ASSERT_HANDSHAKE(RespDgoStable, dgo_valid_o, dgo_ready_i, dgo_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(RespDescStable, desc_valid_o, desc_ready_i, desc_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(RespEventSlotInRange, devt_valid_i, 32'(devt_i.slot) < NUM_SLOTS, clk_i, rst_ni)
  `TN_ASSERT_IMPL(RespEventDirection, event_valid_q && !event_drop_q,
                  event_h2c_q == (rec.kind inside {SK_WRITE, SK_DSM, SK_FW_H2C}), clk_i, rst_ni)
  `TN_ASSERT_IMPL(RespDescSlotFree, event_go && event_desc, !at_be_q[event_slot_q[SLOT_IDX_W-1:0]],
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(RespSwrSlotFree, swr_valid_i, !at_be_q[swr_slot_i[SLOT_IDX_W-1:0]], clk_i, rst_ni)
  `TN_ASSERT_IMPL(RespDropOfRead, event_valid_q && event_drop_q, rec.kind == SK_READ, clk_i, rst_ni)

  // Coverage
  `TN_COVER(RespReadSlotDropped, dgo_valid_o && dgo_ready_i && dgo_o.drop, clk_i, rst_ni)

endmodule
