// No MSI-X message without a CQE event before it, at the tn_irq ports
//
// Each event taken on irq earns one credit and each message write request
// taken by tn_hif spends one. Coalescing and masking only merge or delay
// messages, so the credit never runs out.
module tn_msg_after_cqe_chk
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic irq_valid_i,
    input logic irq_ready_i,
    input logic hwr_valid_i,
    input logic hwr_ready_i
);

  localparam int unsigned CREDIT_W = TAG_W + 2;

  logic [CREDIT_W-1:0] credit_q;
  logic irq_fire, msg_fire;

  assign irq_fire = irq_valid_i && irq_ready_i;
  assign msg_fire = hwr_valid_i && hwr_ready_i;

  // The credit is kept through a controller clear, because the PBA is kept
  // and a message held before the reset is still sent once the vector is
  // deliverable again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (credit_q != '1) begin
      credit_q <= credit_q + CREDIT_W'(irq_fire) - CREDIT_W'(msg_fire && credit_q != '0);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      MsgAfterCqe : assert (!msg_fire || credit_q != '0);
      CoverMsg : cover (msg_fire && credit_q != '0);
      CoverMsgsMerged : cover (msg_fire && credit_q > CREDIT_W'(1));
    end
  end
`else
  MsgAfterCqe :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) msg_fire |-> credit_q != '0);
`endif

endmodule
