// Round-robin pick among a few requesters
module tn_hif_rr #(
    parameter int unsigned N = 3
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clr_i,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] grant_o
);

  `include "tn_assert.svh"

  // Requesters above the last winner go first
  logic [N-1:0] above_q, above_d;
  logic [N-1:0] upper;
  logic [N-1:0] pick_upper;
  logic [N-1:0] pick_any;

  function automatic logic [N-1:0] lowest_set(logic [N-1:0] bits);
    logic [N-1:0] result;
    logic found;
    result = '0;
    found  = 1'b0;
    for (int i = 0; i < int'(N); i++) begin
      if (bits[i] && !found) begin
        result[i] = 1'b1;
        found = 1'b1;
      end
    end
    return result;
  endfunction

  assign upper = req_i & above_q;
  assign pick_upper = lowest_set(upper);
  assign pick_any = lowest_set(req_i);
  assign grant_o = (upper != '0) ? pick_upper : pick_any;

  // Thermometer of the positions above the winner
  always_comb begin
    above_d = above_q;
    if (advance_i && (grant_o != '0)) begin
      above_d = ~((grant_o << 1) - 1'b1);
    end
    if (clr_i) begin
      above_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else begin
      above_q <= above_d;
    end
  end

  // Checks
  `TN_ASSERT_ONEHOT0(RrGrantOneHot, grant_o, clk_i, rst_ni)
  `TN_ASSERT(RrGrantRequested, (grant_o & ~req_i) == '0, clk_i, rst_ni)

endmodule
