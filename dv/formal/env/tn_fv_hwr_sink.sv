// tn_hif as a host write sink that takes beats only for a request it took
module tn_fv_hwr_sink
  import tn_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clr_i,
    input logic     hwr_valid_i,
    input logic     hwr_ready_i,
    input hwr_req_t hwr_i,
    input logic     hwrb_valid_i,
    input logic     hwrb_ready_i
);

  logic [4:0] beats_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
    end else if (clr_i) begin
      beats_owed_q <= '0;
    end else begin
      beats_owed_q <= beats_owed_q + ((hwr_valid_i && hwr_ready_i) ? 5'(hwr_i.len) + 5'd1 : 5'd0)
          - 5'(hwrb_valid_i && hwrb_ready_i);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!hwrb_ready_i || beats_owed_q != '0);
      assume (!hwr_ready_i || beats_owed_q < 5'd8);
    end
  end
`endif

endmodule
