// Single-port RAM wrapper
//
// One access a cycle, read or write. Read data appears one cycle after a
// read and holds until the next read. There is no write mask.
module tn_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             ret_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "tn_assert.svh"

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !ret_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // Checks
  `TN_ASSERT(RamAddrInRange, !en_i || (int'(addr_i) < DEPTH), clk_i, 1'b1)
  `TN_ASSERT(RamNoAccessInRetention, !ret_i || !en_i, clk_i, 1'b1)

endmodule
