// Direct dispatch of Flush and Write Zeroes
//
// These commands need no PRP record, slot or data move, so they leave from
// their own queue instead of waiting behind data commands whose chunks wait
// for tn_dma. Each one opens its progress entry with a total of one and then
// loads its descriptor. The Abort match of the head is registered, so a new
// head waits one cycle before it can leave.
module tn_cmd_direct
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clr_i,
    input  logic                          dispatch_en_i,
    // Commands from decode
    input  logic                          cmd_valid_i,
    output logic                          cmd_ready_o,
    input  direct_ent_t                   cmd_i,
    // Progress
    output logic                          op_valid_o,
    input  logic                          op_ready_i,
    output prog_op_t                      op_o,
    // Back end
    output logic                          desc_valid_o,
    input  logic                          desc_ready_i,
    output be_desc_t                      desc_o,
    // Abort
    input  abort_slot_t [ABORT_SLOTS-1:0] abort_slots_i,
    input  logic        [ABORT_SLOTS-1:0] abort_open_i,
    output logic                          hit_valid_o,
    input  logic                          hit_ready_i,
    output abort_hit_t                    hit_o,
    output logic                          busy_o,
    output logic                          idle_o
);

  `include "tn_assert.svh"

  localparam int unsigned COUNT_W = $clog2(DIRECT_DEPTH + 1);

  logic head_valid;
  direct_ent_t head;
  logic [COUNT_W-1:0] count;

  logic [ABORT_SLOTS-1:0] match_now, match_q;
  logic checked_q;
  logic hit_any;

  logic start;
  logic pop;
  logic desc_valid_q;
  be_desc_t desc_q;

  tn_fifo #(
      .WIDTH($bits(direct_ent_t)),
      .DEPTH(DIRECT_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (count)
  );

  // ------------------------------------------------------------------
  // Abort match of the head
  // ------------------------------------------------------------------
  assign match_now = abort_match(
      abort_slots_i, abort_open_i, head.sqid, head.cid, head.seq
  ) & {ABORT_SLOTS{head_valid}};

  // checked_q says that match_q was taken from the present head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q   <= '0;
      checked_q <= 1'b0;
    end else if (clr_i) begin
      match_q   <= '0;
      checked_q <= 1'b0;
    end else begin
      match_q   <= match_now;
      checked_q <= head_valid && !pop;
    end
  end

  assign hit_any = ((match_q & abort_open_i) != '0);

  // ------------------------------------------------------------------
  // Progress entry, then the descriptor
  // ------------------------------------------------------------------
  // An aborted command opens its entry with a total of zero, so it
  // completes from the progress pipeline with the Abort status.
  assign start = head_valid && checked_q && dispatch_en_i && !desc_valid_q
      && (!hit_any || hit_ready_i);
  assign pop = start && op_ready_i;

  assign op_valid_o = start;
  assign op_o = '{
          op: OP_SET,
          tag: head.tag,
          status: hit_any ? ST_ABORT : STATUS_OK,
          total: hit_any ? '0 : TOTAL_W'(1),
          seq: head.seq
      };

  assign hit_valid_o = pop && hit_any;
  assign hit_o = first_hit(match_q & abort_open_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else if (clr_i) begin
      desc_valid_q <= 1'b0;
    end else if (pop && !hit_any) begin
      desc_valid_q <= 1'b1;
    end else if (desc_ready_i) begin
      desc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      desc_q <=
          no_data_desc(head.tag, head.kind, head.all_ns, head.ns, head.slba, head.nlb, head.fua);
    end
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_o = desc_q;

  assign busy_o = desc_valid_q || (dispatch_en_i && head_valid);
  assign idle_o = !desc_valid_q;

  // Checks
  `TN_ASSERT_HANDSHAKE(DirectDescStable, desc_valid_o, desc_ready_i, desc_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_IMPL(DirectNoData, head_valid, (head.kind == K_FLUSH) || (head.kind == K_WZ), clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(DirectHitOpenSlot, hit_valid_o, abort_open_i[hit_o.slot], clk_i, rst_ni)
  `TN_COVER(DirectQueueFull, 32'(count) == DIRECT_DEPTH, clk_i, rst_ni)

endmodule
