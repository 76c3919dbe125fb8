// Tag free list of one pool
//
// After a clear a counter hands out every tag of the pool once. Tags that
// come back queue in a RAM, and the two oldest wait in flops so that a tag
// can be taken every cycle while the RAM read for the next one is in flight.
module tn_sqf_tags
  import tn_pkg::*;
#(
    parameter int unsigned BASE  = 0,
    parameter int unsigned COUNT = 16
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic ret_i,
    output logic avail_o,
    input  logic pop_i,
    output tag_t tag_o,
    input  logic push_i,
    input  tag_t push_tag_i,
    output logic busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned PTR_W = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam int unsigned CNT_W = $clog2(COUNT + 1);
  localparam int unsigned HEAD_DEPTH = 2;

  logic [CNT_W-1:0] init_q;
  logic [PTR_W-1:0] wptr_q, rptr_q;
  logic [CNT_W-1:0] stored_q;
  logic read_pending_q;
  tag_t [HEAD_DEPTH-1:0] head_q, head_d;
  logic [1:0] head_count_q, head_count_d;
  tag_t ram_rdata;

  logic init_left;
  logic pop_init, pop_head;
  logic [1:0] kept;
  logic push_direct, push_ram;
  logic read_issue;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == COUNT - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign init_left = (32'(init_q) != COUNT);
  assign pop_init = pop_i && init_left;
  assign pop_head = pop_i && !init_left;

  // Head entries left after this cycle's pop, and room for what arrives
  assign kept = head_count_q - 2'(pop_head);
  assign push_direct = push_i && (stored_q == '0) && (32'(kept) + 32'(read_pending_q) < HEAD_DEPTH);
  assign push_ram = push_i && !push_direct;
  assign read_issue = (stored_q != '0) && (32'(kept) + 32'(read_pending_q) < HEAD_DEPTH);

  tn_ram_1r1w #(
      .DEPTH(COUNT),
      .WIDTH(TAG_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (push_ram),
      .waddr_i(wptr_q),
      .wdata_i(push_tag_i),
      .re_i   (read_issue),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  // Shift out the popped tag, then append the RAM word and the direct push
  always_comb begin
    head_d = head_q;
    head_count_d = kept;
    if (pop_head) begin
      head_d[0] = head_q[1];
    end
    if (read_pending_q) begin
      head_d[head_count_d[0]] = ram_rdata;
      head_count_d = head_count_d + 1'b1;
    end
    if (push_direct) begin
      head_d[head_count_d[0]] = push_tag_i;
      head_count_d = head_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q         <= '0;
      wptr_q         <= '0;
      rptr_q         <= '0;
      stored_q       <= '0;
      head_count_q   <= '0;
      read_pending_q <= 1'b0;
    end else if (clr_i) begin
      init_q         <= '0;
      wptr_q         <= '0;
      rptr_q         <= '0;
      stored_q       <= '0;
      head_count_q   <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (pop_init) begin
        init_q <= init_q + 1'b1;
      end
      if (push_ram) begin
        wptr_q <= next_ptr(wptr_q);
      end
      if (read_issue) begin
        rptr_q <= next_ptr(rptr_q);
      end
      stored_q <= stored_q + CNT_W'(push_ram) - CNT_W'(read_issue);
      read_pending_q <= read_issue;
      head_count_q <= head_count_d;
    end
  end

  // Head entries are qualified by the count
  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  assign avail_o = init_left || (head_count_q != '0);
  assign tag_o   = init_left ? tag_t'(BASE + 32'(init_q)) : head_q[0];
  assign busy_o  = read_pending_q || read_issue;

  // Checks
  `TN_ASSERT(TagPopNeedsTag, !pop_i || avail_o, clk_i, rst_ni)
  `TN_ASSERT(TagNoOverflow, !push_ram || (32'(stored_q) < COUNT), clk_i, rst_ni)
  `TN_ASSERT(TagPushInPool, !push_i || (32'(push_tag_i) - BASE < COUNT), clk_i, rst_ni)
  `TN_ASSERT(TagHeadInRange, 32'(head_count_q) <= HEAD_DEPTH, clk_i, rst_ni)
  `TN_ASSERT(TagHeadFull,
             (stored_q == '0) || (32'(head_count_q) + 32'(read_pending_q) == HEAD_DEPTH), clk_i,
             rst_ni)

endmodule
