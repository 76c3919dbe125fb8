// Clock gate wrapper
//
// Latch-based gate: the enable is captured while the clock is low, so a
// glitch on the enable during the high phase never reaches the gated clock.
// test_en_i forces the clock on for scan.
module tn_cg (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic gclk_o
);

`ifdef TN_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(gclk_o)
  );
`else
  logic en_latch;

  /* verilator lint_off LATCH */
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk_o = clk_i & en_latch;
`endif

endmodule
