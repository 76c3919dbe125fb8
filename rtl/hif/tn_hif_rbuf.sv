// Read-data buffer of one client, and the credits that keep it from overflowing
//
// A read takes one credit per beat when it is granted, and a credit comes back
// when the client takes a beat, so every beat that arrives finds room and the
// host R channel never waits for this client. The beats are kept in a RAM FIFO
// with its bypass on, so a beat reaches the client in the next cycle when the
// RAM is empty and the output FIFO has room.
module tn_hif_rbuf
  import tn_pkg::*;
#(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic ret_i,

    // Credits for the request on offer
    input  blen_t len_i,
    output logic  fits_o,
    input  logic  grant_i,

    // Beats from the router
    input logic      in_valid_i,
    input hrd_beat_t in_beat_i,

    // Client
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output hrd_beat_t out_beat_o,

    output logic busy_o
);

  `include "tn_assert.svh"

  // Wide enough for the FIFO's count, which allows for its output FIFO
  localparam int unsigned HELD_W = $clog2(DEPTH + 3);

  logic [CNT_W-1:0] credits_q, credits_d;
  logic [ CNT_W-1:0] granted_beats;
  logic              pop;
  logic [HELD_W-1:0] held;
  logic              empty;

  // Credits
  assign granted_beats = CNT_W'(len_i) + 1'b1;
  assign fits_o = (credits_q > CNT_W'(len_i));

  always_comb begin
    credits_d = credits_q + CNT_W'(pop);
    if (grant_i) begin
      credits_d = credits_d - granted_beats;
    end
    if (clr_i) begin
      credits_d = CNT_W'(DEPTH);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CNT_W'(DEPTH);
    end else begin
      credits_q <= credits_d;
    end
  end

  // Beat FIFO
  // The credits keep the FIFO from filling, and busy_o covers every beat it
  // holds, so its ready and read status are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  // slang lint_off empty-output-connection
  tn_ram_fifo #(
      .WIDTH ($bits(hrd_beat_t)),
      .DEPTH (DEPTH),
      .BYPASS(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .ret_i      (ret_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (),
      .in_data_i  (in_beat_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat_o),
      .count_o    (held),
      .empty_o    (empty),
      .busy_o     ()
  );
  // slang lint_on empty-output-connection
  /* verilator lint_on PINCONNECTEMPTY */

  assign pop = out_valid_o && out_ready_i;
  assign busy_o = !empty;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_IMPL(GrantFits, grant_i, fits_o, clk_i, rst_ni)
  `TN_ASSERT(CreditsInRange, credits_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT(HeldInRange, held <= HELD_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoBeatWithoutCredit, in_valid_i, held < HELD_W'(DEPTH), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Beats granted and not yet arrived, kept for the credit check only
  logic [CNT_W-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (clr_i) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (grant_i ? granted_beats : '0) - CNT_W'(in_valid_i);
    end
  end

  // Every credit not held by the client is room in the buffer or a beat on its way
  `TN_ASSERT(
      CreditsMatchRoom,
      (HELD_W + 1)'(credits_q) + (HELD_W + 1)'(in_flight_q) + (HELD_W + 1)'(held) == (HELD_W + 1)'(DEPTH),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(BeatWasGranted, in_valid_i, in_flight_q != '0, clk_i, rst_ni)
`endif

endmodule
