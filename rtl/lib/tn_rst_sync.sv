// Reset synchronizer: asynchronous assertion, synchronous release
module tn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no
);

  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 2'b00;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  // Scan drives the reset straight from the pin
  assign rst_no = test_en_i ? rst_ni : stage_q[1];

endmodule
