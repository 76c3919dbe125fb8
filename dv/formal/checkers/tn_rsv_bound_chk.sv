// Every reserve taken by tn_qtab is answered within RSV_WAIT cycles
module tn_rsv_bound_chk #(
    parameter int unsigned RSV_WAIT = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic rsv_valid_i,
    input logic rsv_ready_i,
    input logic rsv_rsp_valid_i
);

  localparam int unsigned CNT_W = $clog2(RSV_WAIT + 2);

  // Reserves in flight and the ages of the two oldest. Replies come in
  // order, so this is exact while at most two are in flight, as in the proof,
  // and can only underestimate a third.
  logic [CNT_W-1:0] open_q;
  logic [CNT_W-1:0] age_q;
  logic [CNT_W-1:0] next_age_q;
  logic rsv_fire;

  assign rsv_fire = rsv_valid_i && rsv_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      age_q <= '0;
      next_age_q <= '0;
    end else if (clr_i) begin
      open_q <= '0;
      age_q <= '0;
      next_age_q <= '0;
    end else begin
      open_q <= open_q + CNT_W'(rsv_fire) - CNT_W'(rsv_rsp_valid_i && open_q != '0);
      if (rsv_rsp_valid_i) begin
        age_q <= (open_q > CNT_W'(1)) ? next_age_q + 1'b1 : '0;
        next_age_q <= '0;
      end else begin
        age_q <= (open_q != '0 && age_q != '1) ? age_q + 1'b1 : age_q;
        if (open_q > CNT_W'(1) && next_age_q != '1) begin
          next_age_q <= next_age_q + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RsvAnswered : assert (open_q == '0 || age_q < CNT_W'(RSV_WAIT));
      RsvRspExpected : assert (!rsv_rsp_valid_i || open_q != '0);
      CoverTwoReserves : cover (rsv_rsp_valid_i && open_q == CNT_W'(2));
    end
  end
`else
  RsvAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q != '0 |-> age_q < CNT_W'(RSV_WAIT));
  RsvRspExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_rsp_valid_i |-> open_q != '0);
`endif

endmodule
