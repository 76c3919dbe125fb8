// FIFO in a one-read one-write RAM, read ahead into a two-entry output FIFO
//
// The RAM takes a cycle to read, so we read it ahead whenever the output FIFO
// can take the word in the next cycle, and the output always comes from flops.
// A word written to an empty FIFO is presented three cycles later. With BYPASS
// set, a word goes straight into the output FIFO when the RAM is empty, no RAM
// read is on its way and the output FIFO has room, and is presented in the next
// cycle. The FIFO holds DEPTH words in the RAM and two in the output FIFO.
module tn_ram_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 64,
    parameter  bit          BYPASS  = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 3)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clr_i,
    input  logic               ret_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               empty_o,
    output logic               busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit DEPTH_IS_POW2 = (DEPTH & (DEPTH - 1)) == 0;

  logic [  PTR_W-1:0] wptr_q;
  logic [  PTR_W-1:0] rptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] ram_count_d;
  logic               read_pending_q;
  logic               ram_we;
  logic               ram_re;
  logic [  WIDTH-1:0] ram_rdata;

  logic               bypass;
  logic               out_push;
  logic               out_room;
  logic [  WIDTH-1:0] out_in;
  logic [        1:0] out_count;
  logic               pop;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    if (!DEPTH_IS_POW2 && (ptr == PTR_W'(DEPTH - 1))) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // A writer may raise in_valid_i only while in_ready_o is high. The users
  // reserve room before a word is sent, so we leave the write ungated here and
  // check the rule below.
  assign in_ready_o = (ram_count_q != COUNT_W'(DEPTH));

  // Bypass or RAM
  // A word may pass the RAM only when nothing older is in it or on its way
  // out of it.
  assign bypass = BYPASS && in_valid_i && (ram_count_q == '0) && !read_pending_q && out_room;
  assign ram_we = in_valid_i && !bypass;

  // Read ahead while the output FIFO can take the word next cycle
  assign ram_re = (ram_count_q != '0)
      && ((3'(out_count) + 3'(read_pending_q) - 3'(pop)) <= 3'(OUT_DEPTH - 1));

  always_comb begin
    ram_count_d = ram_count_q;
    case ({
      ram_we, ram_re
    })
      2'b10:   ram_count_d = ram_count_q + 1'b1;
      2'b01:   ram_count_d = ram_count_q - 1'b1;
      default: ram_count_d = ram_count_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (clr_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_we) begin
        wptr_q <= next_ptr(wptr_q);
      end
      if (ram_re) begin
        rptr_q <= next_ptr(rptr_q);
      end
      ram_count_q <= ram_count_d;
      read_pending_q <= ram_re;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (ram_we && !ret_i),
      .waddr_i(wptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_re && !ret_i),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  // Output FIFO
  assign out_push = bypass || read_pending_q;
  assign out_in   = (BYPASS && !read_pending_q) ? in_data_i : ram_rdata;

  tn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (out_push),
      .in_ready_o (out_room),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (out_count)
  );

  assign pop = out_valid_o && out_ready_i;

  // Status
  // busy_o covers the RAM reads, so a clock gate that also follows in_valid_i
  // and out_valid_o never stops a word on its way out.
  assign count_o = ram_count_q + COUNT_W'(read_pending_q) + COUNT_W'(out_count);
  assign empty_o = (ram_count_q == '0) && !read_pending_q && (out_count == '0);
  assign busy_o = ram_re || read_pending_q;

  // Checks
  `TN_ASSERT_IMPL(RamFifoPushHasRoom, in_valid_i, in_ready_o, clk_i, rst_ni)
  `TN_ASSERT(RamFifoCountInRange, ram_count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT(RamFifoReadAhead, 3'(out_count) + 3'(read_pending_q) <= 3'(OUT_DEPTH), clk_i, rst_ni)
  `TN_ASSERT_IMPL(RamFifoWordHasRoom, read_pending_q, out_room, clk_i, rst_ni)

  `TN_COVER(RamFifoFull, !in_ready_o, clk_i, rst_ni)
  if (BYPASS) begin : g_bypass_cover
    `TN_COVER(RamFifoThroughRam, ram_we, clk_i, rst_ni)
  end

endmodule
