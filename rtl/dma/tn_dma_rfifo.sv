// RAM-backed FIFO with a two-entry output buffer
//
// The RAM read takes a cycle, so we read ahead into two output registers and
// the output is always taken from flops. clr_i empties it in one cycle.
module tn_dma_rfifo #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AW    = $clog2(DEPTH),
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
    output logic             busy_o,
    output logic             empty_o
);

  `include "tn_assert.svh"

  logic [AW-1:0] wptr_q, rptr_q;
  logic [CNT_W-1:0] ram_count_q, ram_count_d;
  logic read_pending_q;
  logic [WIDTH-1:0] buffer_q[2];
  logic [1:0] buffer_count_q, buffer_count_d;
  logic buffer_head_q;
  logic [WIDTH-1:0] ram_rdata;
  logic push, pop, ram_re;

  assign in_ready_o = (ram_count_q != CNT_W'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign out_valid_o = (buffer_count_q != '0);
  assign out_data_o = buffer_q[buffer_head_q];
  assign pop = out_valid_o && out_ready_i;

  // Read ahead while the output buffer can take the word next cycle
  assign ram_re = (ram_count_q != '0)
      && ((3'(buffer_count_q) + 3'(read_pending_q) - 3'(pop)) <= 3'd1);

  always_comb begin
    ram_count_d = ram_count_q;
    case ({
      push, ram_re
    })
      2'b10:   ram_count_d = ram_count_q + 1'b1;
      2'b01:   ram_count_d = ram_count_q - 1'b1;
      default: ram_count_d = ram_count_q;
    endcase
    buffer_count_d = buffer_count_q + 2'(read_pending_q) - 2'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      buffer_count_q <= '0;
      buffer_head_q <= 1'b0;
    end else if (clr_i) begin
      wptr_q <= '0;
      rptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      buffer_count_q <= '0;
      buffer_head_q <= 1'b0;
    end else begin
      if (push) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (ram_re) begin
        rptr_q <= rptr_q + 1'b1;
      end
      ram_count_q <= ram_count_d;
      read_pending_q <= ram_re;
      buffer_count_q <= buffer_count_d;
      if (pop) begin
        buffer_head_q <= !buffer_head_q;
      end
    end
  end

  // A returning word lands behind the words held before this cycle
  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      buffer_q[buffer_head_q^(buffer_count_q==2'd1)] <= ram_rdata;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (push && !ret_i),
      .waddr_i(wptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_re && !ret_i),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  assign busy_o  = read_pending_q || ram_re;
  assign empty_o = (ram_count_q == '0) && !read_pending_q && (buffer_count_q == '0);

  // Checks
  `TN_ASSERT(RfifoBufferInRange, buffer_count_q <= 2'd2, clk_i, rst_ni)
  `TN_ASSERT(RfifoCountInRange, ram_count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(RfifoOutStable, out_valid_o, out_ready_i, out_data_o, clk_i,
                       rst_ni && !clr_i)

endmodule
