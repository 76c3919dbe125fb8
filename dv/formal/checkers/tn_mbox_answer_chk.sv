// Every mailbox access is answered once, in time and with the right word
module tn_mbox_answer_chk
  import tn_pkg::*;
#(
    parameter int unsigned ANSWER_WAIT = 4
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    clr_i,
    input logic    rb_valid_i,
    input logic    rb_ready_i,
    input rb_req_t rb_req_i,
    input logic    rb_rsp_valid_i,
    input rb_rsp_t rb_rsp_i,
    // Context RAM output, held constant by the harness
    input sqe_t    sqe_i
);

  localparam int unsigned AGE_W = $clog2(ANSWER_WAIT + 2);

  // The access in flight. Nothing here is cleared by clr_i, because the
  // access came from a bus that the clear does not reset.
  logic open_q;
  logic [AGE_W-1:0] age_q;
  logic write_q;
  logic window_q;
  logic write_only_q;
  logic unmapped_q;
  logic cut_q;
  logic [3:0] word_q;

  logic take;
  logic [15:0] addr;
  logic window;
  logic write_only;
  logic mapped;

  assign take = rb_valid_i && rb_ready_i;
  assign addr = 16'(rb_req_i.addr);
  assign window = (addr[15:6] == 10'h021);
  assign write_only = (addr == 16'h0808) || (addr == 16'h081c) || (addr == 16'h0828);
  assign mapped = (addr[15:8] == 8'h08) && (addr[1:0] == 2'b00) && (addr[7:0] <= 8'h30);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      age_q  <= '0;
      cut_q  <= 1'b0;
    end else if (take) begin
      open_q <= 1'b1;
      age_q  <= AGE_W'(1);
      cut_q  <= clr_i;
    end else if (rb_rsp_valid_i) begin
      open_q <= 1'b0;
      age_q  <= '0;
      cut_q  <= 1'b0;
    end else if (open_q) begin
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      cut_q <= cut_q || clr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      write_q      <= rb_req_i.write;
      window_q     <= window;
      write_only_q <= write_only;
      unmapped_q   <= (addr[15:8] == 8'h08) && !mapped && !window;
      word_q       <= addr[5:2];
    end
  end

  // The answer the access should get, where it is known without the mailbox state
  logic answer_ok;
  logic [31:0] window_word;

  assign window_word = sqe_i[{word_q, 5'd0}+:32];

  always_comb begin
    answer_ok = 1'b1;
    if (unmapped_q) begin
      answer_ok = rb_rsp_i.err;
    end else if (write_q) begin
      answer_ok = (rb_rsp_i.rdata == '0) && (!window_q || !rb_rsp_i.err);
    end else if (window_q) begin
      answer_ok = !rb_rsp_i.err && ((rb_rsp_i.rdata == window_word)
          || (cut_q && rb_rsp_i.rdata == '0));
    end else if (write_only_q) begin
      answer_ok = !rb_rsp_i.err && (rb_rsp_i.rdata == '0);
    end
  end

  // One access at a time on the register bus
`ifdef FORMAL
  always_comb begin
    if (rst_ni && open_q) begin
      assume (!rb_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      MboxAnswerBound : assert (!open_q || rb_rsp_valid_i || age_q < AGE_W'(ANSWER_WAIT));
      MboxAnswerExpected : assert (!rb_rsp_valid_i || open_q);
      MboxAnswerRight : assert (!(rb_rsp_valid_i && open_q) || answer_ok);
      CoverCutWindowRead : cover (rb_rsp_valid_i && open_q && window_q && !write_q && cut_q);
      CoverClearOnAnswer : cover (rb_rsp_valid_i && open_q && clr_i);
      CoverWindowRead : cover (rb_rsp_valid_i && open_q && window_q && !write_q && !cut_q);
    end
  end
`else
  OneAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> !rb_valid_i);
  MboxAnswerBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && !rb_rsp_valid_i |-> age_q < AGE_W'(ANSWER_WAIT));
  MboxAnswerExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_rsp_valid_i |-> open_q);
  MboxAnswerRight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_rsp_valid_i && open_q |-> answer_ok);
`endif

endmodule
