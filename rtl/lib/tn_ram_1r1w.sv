// One-read one-write RAM wrapper
//
// Synchronous read with one cycle of latency. A read of the address being
// written in the same cycle returns the old word, so callers that need the
// new value bypass it themselves. There is no write mask, because the
// macros behind this wrapper have none.
module tn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             ret_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "tn_assert.svh"

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i && !ret_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i && !ret_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Checks
  `TN_ASSERT(RamWaddrInRange, !we_i || (int'(waddr_i) < DEPTH), clk_i, 1'b1)
  `TN_ASSERT(RamRaddrInRange, !re_i || (int'(raddr_i) < DEPTH), clk_i, 1'b1)
  `TN_ASSERT(RamNoAccessInRetention, !ret_i || !(we_i || re_i), clk_i, 1'b1)

endmodule
