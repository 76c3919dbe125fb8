// Simulation model of the ASAP7 platform macro fakeregfile_128x64

module fakeregfile_128x64 (
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out
);
  reg [63:0] mem[0:127];

  // Start value of the gate-level test
`ifdef GL_MACRO_INIT
  initial for (int word = 0; word < 128; word++) mem[word] = {64{`GL_MACRO_INIT}};
`endif

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule
