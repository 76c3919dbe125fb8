// Simulation model of the ASAP7 platform macro fakeregfile_32x46

module fakeregfile_32x46 (
    input             wclk,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out
);
  reg [45:0] mem[0:31];

  // Start value of the gate-level test
`ifdef GL_MACRO_INIT
  initial for (int word = 0; word < 32; word++) mem[word] = {46{`GL_MACRO_INIT}};
`endif

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule
