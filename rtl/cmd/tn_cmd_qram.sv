// RAM-backed FIFO with a two-entry flop output buffer
//
// Entries sit in a tn_ram_1r1w and are read ahead into a small flop FIFO,
// so the consumer sees a plain ready/valid head. A read is issued only while
// the output buffer has room for it, which keeps the RAM output from ever
// being overwritten before it is captured.
module tn_cmd_qram #(
    parameter  int unsigned WIDTH = 16,
    parameter  int unsigned DEPTH = 1024,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clr_i,
    input  logic             ret_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic             empty_o
);

  `include "tn_assert.svh"

  logic [PTR_W-1:0] wptr_q, rptr_q;
  logic [CNT_W-1:0] ram_count_q, total_q;
  logic read_q;
  logic push, read;
  logic [WIDTH-1:0] ram_rdata;
  logic [      1:0] buf_count;
  logic             buf_in_ready;
  logic             pop;

  assign in_ready_o = (total_q != CNT_W'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Read ahead while the output buffer has a free place for the word
  assign read = (ram_count_q != '0) && ((32'(buf_count) + 32'(read_q)) < 2) && !ret_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q      <= '0;
      rptr_q      <= '0;
      ram_count_q <= '0;
      total_q     <= '0;
      read_q      <= 1'b0;
    end else if (clr_i) begin
      wptr_q      <= '0;
      rptr_q      <= '0;
      ram_count_q <= '0;
      total_q     <= '0;
      read_q      <= 1'b0;
    end else begin
      if (push) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (read) begin
        rptr_q <= rptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + CNT_W'(push) - CNT_W'(read);
      total_q     <= total_q + CNT_W'(push) - CNT_W'(pop);
      read_q      <= read;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (push),
      .waddr_i(wptr_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  tn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (read_q && !clr_i),
      .in_ready_o (buf_in_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (buf_count)
  );

  assign empty_o = (total_q == '0);

  // Checks
  `TN_ASSERT(QramBufferTakesRead, !read_q || buf_in_ready || clr_i, clk_i, rst_ni)
  `TN_ASSERT(QramCountInRange, total_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT(QramRamCountBelowTotal, ram_count_q <= total_q, clk_i, rst_ni)

endmodule
