// Valid/ready rule as an environment assumption
module tn_fv_hold #(
    parameter int unsigned WIDTH = 1,
    // The sender may drop a valid that was not taken, and raise a new one later
    parameter bit WITHDRAW = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] data_i
);

  logic held_q;
  logic [WIDTH-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= valid_i && !ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni && held_q) begin
      assume ((WITHDRAW || valid_i) && (!valid_i || data_i == data_q));
    end
  end
`endif

endmodule
