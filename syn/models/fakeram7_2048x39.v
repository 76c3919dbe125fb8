// Simulation model of the ASAP7 platform macro fakeram7_2048x39

module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);
  reg [38:0] mem[0:2047];

  // Start value of the gate-level test
`ifdef GL_MACRO_INIT
  initial for (int word = 0; word < 2048; word++) mem[word] = {39{`GL_MACRO_INIT}};
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end
endmodule
