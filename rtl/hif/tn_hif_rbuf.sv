// Read-data buffer of one client, and the credits that keep it from overflowing
//
// A read takes one credit per beat when it is granted, and a credit comes back
// when the client takes a beat, so every beat that arrives finds room and the
// host R channel never waits for this client. Beats go straight into a
// two-entry output buffer while the RAM is empty and queue in the RAM behind
// it otherwise.
module tn_hif_rbuf
  import tn_pkg::*;
#(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AW    = $clog2(DEPTH),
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

  localparam int unsigned OUT_DEPTH = 2;

  logic [CNT_W-1:0] credits_q, credits_d;
  logic [CNT_W-1:0] granted_beats;
  logic             pop;

  logic [   AW-1:0] wptr_q;
  logic [   AW-1:0] rptr_q;
  logic [CNT_W-1:0] ram_count_q, ram_count_d;
  logic            read_pending_q;
  logic            ram_we;
  logic            ram_re;
  hrd_beat_t       ram_rdata;

  logic            bypass;
  logic            out_push;
  logic            out_room;
  hrd_beat_t       out_in;
  logic      [1:0] out_count;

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

  // Bypass or RAM
  // A beat may pass the RAM only when nothing older is in it or on its way
  // out of it.
  assign bypass = in_valid_i && (ram_count_q == '0) && !read_pending_q && out_room;
  assign ram_we = in_valid_i && !bypass;

  // Read ahead while the output buffer can take the word next cycle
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
        wptr_q <= wptr_q + 1'b1;
      end
      if (ram_re) begin
        rptr_q <= rptr_q + 1'b1;
      end
      ram_count_q <= ram_count_d;
      read_pending_q <= ram_re;
    end
  end

  tn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(hrd_beat_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (ram_we && !ret_i),
      .waddr_i(wptr_q),
      .wdata_i(in_beat_i),
      .re_i   (ram_re && !ret_i),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata)
  );

  // Output buffer
  assign out_push = bypass || read_pending_q;
  assign out_in   = read_pending_q ? ram_rdata : in_beat_i;

  tn_fifo #(
      .WIDTH($bits(hrd_beat_t)),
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
      .out_data_o (out_beat_o),
      .count_o    (out_count)
  );

  assign pop = out_valid_o && out_ready_i;
  assign busy_o = out_valid_o || (ram_count_q != '0) || read_pending_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  logic [CNT_W+1:0] held;

  assign held = (CNT_W + 2)'(ram_count_q) + (CNT_W + 2)'(read_pending_q) + (CNT_W + 2)'(out_count);

  `TN_ASSERT_IMPL(GrantFits, grant_i, fits_o, clk_i, rst_ni)
  `TN_ASSERT(CreditsInRange, credits_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT(HeldInRange, held <= (CNT_W + 2)'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoRamOverflow, ram_we, ram_count_q != CNT_W'(DEPTH), clk_i, rst_ni)
  `TN_ASSERT_IMPL(RamWordHasRoom, read_pending_q, out_room, clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoBeatWithoutCredit, in_valid_i, held < (CNT_W + 2)'(DEPTH), clk_i, rst_ni)

  `TN_COVER(RbufThroughRam, ram_we, clk_i, rst_ni)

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
  `TN_ASSERT(CreditsMatchRoom,
             (CNT_W + 2)'(credits_q) + (CNT_W + 2)'(in_flight_q) + held == (CNT_W + 2)'(DEPTH),
             clk_i, rst_ni)
  `TN_ASSERT_IMPL(BeatWasGranted, in_valid_i, in_flight_q != '0, clk_i, rst_ni)
`endif

endmodule
