// Two-level round-robin pick over the CQs
module tn_cq_pick
  import tn_pkg::*;
#(
    parameter  int unsigned WIDTH = NUM_Q,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clr_i,
    input  logic [WIDTH-1:0] request_i,
    input  logic             advance_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] index_o
);

  `include "tn_assert.svh"

  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = (WIDTH + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PAD = GROUPS * GROUP_SIZE;

  // First set bit at or above the pointer, else the first set bit
  function automatic logic [GROUP_W-1:0] rr16(logic [GROUP_SIZE-1:0] vec, logic [GROUP_W-1:0] ptr);
    logic [GROUP_W-1:0] low_any;
    logic [GROUP_W-1:0] low_upper;
    logic found_any;
    logic found_upper;
    low_any = '0;
    low_upper = '0;
    found_any = 1'b0;
    found_upper = 1'b0;
    for (int unsigned i = 0; i < GROUP_SIZE; i++) begin
      if (vec[i] && !found_any) begin
        low_any   = GROUP_W'(i);
        found_any = 1'b1;
      end
      if (vec[i] && !found_upper && (GROUP_W'(i) >= ptr)) begin
        low_upper   = GROUP_W'(i);
        found_upper = 1'b1;
      end
    end
    return found_upper ? low_upper : low_any;
  endfunction

  function automatic logic [SEL_W-1:0] rr_groups(logic [GROUPS-1:0] vec, logic [SEL_W-1:0] ptr);
    logic [SEL_W-1:0] low_any;
    logic [SEL_W-1:0] low_upper;
    logic found_any;
    logic found_upper;
    low_any = '0;
    low_upper = '0;
    found_any = 1'b0;
    found_upper = 1'b0;
    for (int unsigned i = 0; i < GROUPS; i++) begin
      if (vec[i] && !found_any) begin
        low_any   = SEL_W'(i);
        found_any = 1'b1;
      end
      if (vec[i] && !found_upper && (SEL_W'(i) >= ptr)) begin
        low_upper   = SEL_W'(i);
        found_upper = 1'b1;
      end
    end
    return found_upper ? low_upper : low_any;
  endfunction

  logic [PAD-1:0] padded;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][GROUP_W-1:0] group_pick;
  logic [GROUPS-1:0][GROUP_W-1:0] group_ptr_q;
  logic [SEL_W-1:0] top_ptr_q;
  logic [SEL_W-1:0] top_pick;
  logic [SEL_W+GROUP_W-1:0] wide_index;

  assign padded = PAD'(request_i);

  // Level one, inside each group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_any[g]  = |padded[g*GROUP_SIZE+:GROUP_SIZE];
    assign group_pick[g] = rr16(padded[g*GROUP_SIZE+:GROUP_SIZE], group_ptr_q[g]);
  end

  // Level two, among groups
  assign top_pick = rr_groups(group_any, top_ptr_q);
  assign valid_o = |group_any;
  assign wide_index = {top_pick, group_pick[top_pick]};
  assign index_o = wide_index[IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_ptr_q <= '0;
      top_ptr_q   <= '0;
    end else if (clr_i) begin
      group_ptr_q <= '0;
      top_ptr_q   <= '0;
    end else if (advance_i && valid_o) begin
      group_ptr_q[top_pick] <= group_pick[top_pick] + 1'b1;
      top_ptr_q <= (top_pick == SEL_W'(GROUPS - 1)) ? '0 : top_pick + 1'b1;
    end
  end

  // Checks
  `TN_ASSERT_IMPL(PickIsRequested, valid_o, request_i[index_o], clk_i, rst_ni)
  `TN_ASSERT(PickIndexInRange, !valid_o || ({1'b0, wide_index} < (SEL_W + GROUP_W + 1)'(WIDTH)),
             clk_i, rst_ni)
endmodule
