// Simulation model of the ASAP7 platform macro fakeram7_256x256

module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);
  reg [255:0] mem[0:255];

  // Start value of the gate-level test
`ifdef GL_MACRO_INIT
  initial for (int word = 0; word < 256; word++) mem[word] = {256{`GL_MACRO_INIT}};
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end
endmodule
