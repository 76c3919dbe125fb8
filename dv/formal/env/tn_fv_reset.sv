// Reset in the first cycle only
module tn_fv_reset (
    input logic clk_i,
    input logic rst_ni
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

endmodule
