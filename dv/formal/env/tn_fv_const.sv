// Input that keeps the value it had in the first cycle
module tn_fv_const #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic [WIDTH-1:0] value_i
);

  logic started_q = 1'b0;
  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    value_q   <= value_i;
  end

`ifdef FORMAL
  always_comb begin
    if (started_q) begin
      assume (value_i == value_q);
    end
  end
`endif

endmodule
