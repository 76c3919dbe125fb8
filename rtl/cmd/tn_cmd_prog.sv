// Per-tag progress of I/O commands
//
// One read-modify-write a cycle on the progress RAM: SET opens a command
// with its chunk total, DONE counts a finished chunk, STOP cuts the total
// down to what was dispatched, and FAIL keeps a failure of a chunk that is
// not done yet. When the done count reaches the total the command's
// completion request is queued with its first failing status.
module tn_cmd_prog
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clr_i,
    input  logic     ret_i,
    // Chunk events (priority)
    input  logic     op_a_valid_i,
    output logic     op_a_ready_o,
    input  prog_op_t op_a_i,
    // Dispatch events
    input  logic     op_b_valid_i,
    output logic     op_b_ready_o,
    input  prog_op_t op_b_i,
    // Completion requests
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_src_t cpl_o,
    // A chunk of this tag has failed
    output logic     fail_valid_o,
    output tag_t     fail_tag_o,
    output logic     busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned ENT_W = $bits(prog_ent_t);

  logic accept;
  logic in_valid;
  prog_op_t in_op;

  logic stage_valid_q;
  prog_op_t stage_op_q;
  prog_ent_t ram_rdata, current, next;
  logic finished;
  logic advance;

  logic last_valid_q;
  tag_t last_tag_q;
  prog_ent_t last_ent_q;

  logic fifo_ready;
  logic [1:0] fifo_count;
  cpl_src_t cpl_push;

  // Accept
  assign accept = !stage_valid_q || advance;
  assign op_a_ready_o = accept;
  assign op_b_ready_o = accept && !op_a_valid_i;
  assign in_valid = accept && (op_a_valid_i || op_b_valid_i);
  assign in_op = op_a_valid_i ? op_a_i : op_b_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (clr_i) begin
      stage_valid_q <= 1'b0;
    end else if (accept) begin
      stage_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      stage_op_q <= in_op;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(ENT_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (advance),
      .waddr_i(stage_op_q.tag[$clog2(NUM_TAGS)-1:0]),
      .wdata_i(next),
      .re_i   (in_valid),
      .raddr_i(in_op.tag[$clog2(NUM_TAGS)-1:0]),
      .rdata_o(ram_rdata)
  );

  // The RAM returns the old word when the previous operation wrote the same
  // tag in the cycle of our read, so we take the last written entry instead.
  assign current = (last_valid_q && (last_tag_q == stage_op_q.tag)) ? last_ent_q : ram_rdata;

  // Update
  always_comb begin
    next = current;
    case (stage_op_q.op)
      OP_SET: begin
        next.total  = stage_op_q.total;
        next.done   = '0;
        next.status = stage_op_q.status;
        next.seq    = stage_op_q.seq;
      end
      OP_STOP: begin
        next.total = stage_op_q.total;
        if (status_is_ok(current.status)) begin
          next.status = stage_op_q.status;
        end
      end
      OP_DONE: begin
        next.done = current.done + 1'b1;
        if (status_is_ok(current.status)) begin
          next.status = stage_op_q.status;
        end
      end
      OP_FAIL: begin
        if (status_is_ok(current.status)) begin
          next.status = stage_op_q.status;
        end
      end
      default: ;
    endcase
  end

  // The stage waits for room in the completion queue whether or not this
  // operation finishes its command. That keeps the RAM output off the path
  // to the input readies.
  assign finished = (next.done == next.total);
  assign advance  = stage_valid_q && fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (clr_i) begin
      last_valid_q <= 1'b0;
    end else if (advance) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      last_tag_q <= stage_op_q.tag;
      last_ent_q <= next;
    end
  end

  assign fail_valid_o = advance && ((stage_op_q.op == OP_DONE) || (stage_op_q.op == OP_FAIL))
      && !status_is_ok(
      stage_op_q.status
  );
  assign fail_tag_o = stage_op_q.tag;

  // Completion queue
  assign cpl_push = '{
          cpl: '{tag: stage_op_q.tag, status: next.status, dw0: '0},
          io: 1'b1,
          seq: next.seq
      };

  tn_fifo #(
      .WIDTH($bits(cpl_src_t)),
      .DEPTH(2)
  ) u_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (advance && finished),
      .in_ready_o (fifo_ready),
      .in_data_i  (cpl_push),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (fifo_count)
  );

  assign busy_o = stage_valid_q || (fifo_count != '0);

  // Checks
  `TN_ASSERT_IMPL(ProgDoneBelowTotal, stage_valid_q && (stage_op_q.op == OP_DONE),
                  current.done < current.total, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ProgFailOpenChunk, stage_valid_q && (stage_op_q.op == OP_FAIL),
                  current.done < current.total, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ProgStopNotBelowDone, stage_valid_q && (stage_op_q.op == OP_STOP),
                  stage_op_q.total >= current.done, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ProgTotalInRange, stage_valid_q, 32'(next.total) <= (1 << MDTS), clk_i, rst_ni)

endmodule
