// Simulation model of the ASAP7 platform macro fakeram7_128x64

module fakeram7_128x64 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 6:0] addr_in,
    input      [63:0] wd_in,
    output reg [63:0] rd_out
);
  reg [63:0] mem[0:127];

  // Start value of the gate-level test
`ifdef GL_MACRO_INIT
  initial for (int word = 0; word < 128; word++) mem[word] = {64{`GL_MACRO_INIT}};
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end
endmodule
