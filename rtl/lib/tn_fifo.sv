// Flop FIFO with ready/valid on both sides
//
// Depth 1 and above. clr_i empties the FIFO in one cycle. The output is
// taken straight from the storage, so the read side has no combinational
// path from the write side.
module tn_fifo #(
    parameter  int unsigned             WIDTH      = 8,
    parameter  int unsigned             DEPTH      = 2,
    parameter  logic        [WIDTH-1:0] RESET_MASK = '0,
    localparam int unsigned             PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned             CNT_W      = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clr_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic [CNT_W-1:0] count_o
);

  `include "tn_assert.svh"

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] mem_reset_q[DEPTH];
  logic [PTR_W-1:0] wptr_q, wptr_d;
  logic [PTR_W-1:0] rptr_q, rptr_d;
  logic [CNT_W-1:0] count_q, count_d;
  logic push, pop;

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = (mem_q[rptr_q] & ~RESET_MASK) | (mem_reset_q[rptr_q] & RESET_MASK);
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_comb begin
    wptr_d  = wptr_q;
    rptr_d  = rptr_q;
    count_d = count_q;
    if (push) begin
      wptr_d = next_ptr(wptr_q);
    end
    if (pop) begin
      rptr_d = next_ptr(rptr_q);
    end
    case ({
      push, pop
    })
      2'b10:   count_d = count_q + 1'b1;
      2'b01:   count_d = count_q - 1'b1;
      default: count_d = count_q;
    endcase
    if (clr_i) begin
      wptr_d  = '0;
      rptr_d  = '0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      wptr_q  <= wptr_d;
      rptr_q  <= rptr_d;
      count_q <= count_d;
    end
  end

  // Storage
  // Bits in RESET_MASK are kept in flops with a reset, for fields the reader
  // uses in control state. An unwritten entry then reads as 0 in the netlist
  // too, where its unknown bits could otherwise pass a masking select.
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wptr_q] <= in_data_i & ~RESET_MASK;
    end
  end

  if (RESET_MASK != '0) begin : g_reset_bits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_reset_q <= '{default: '0};
      end else if (push) begin
        mem_reset_q[wptr_q] <= in_data_i & RESET_MASK;
      end
    end
  end else begin : g_no_reset_bits
    assign mem_reset_q = '{default: '0};
  end

  // Checks
  `TN_ASSERT(FifoCountInRange, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  // The clear disables the check, so a pending attempt ends with it
  `TN_ASSERT_HANDSHAKE(FifoOutStable, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni && !clr_i)

endmodule
