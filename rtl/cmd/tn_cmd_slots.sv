// Buffer slot free list
//
// After a clear every slot below the programmed count is handed out once
// from a counter. Returned slots go into a FIFO and are reused from there,
// so a clear takes one cycle and no RAM is walked.
module tn_cmd_slots
  import tn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clr_i,
    input  logic  [7:0] slot_count_i,
    output logic        avail_o,
    output slot_t       slot_o,
    input  logic        take_i,
    input  logic        free_valid_i,
    input  slot_t       free_slot_i
);

  `include "tn_assert.svh"

  localparam int unsigned CNT_W = $clog2(NUM_SLOTS + 1);

  logic [     31:0] requested;
  logic [CNT_W-1:0] fresh_q;
  logic [CNT_W-1:0] limit;
  logic [CNT_W-1:0] fifo_count;
  logic             fresh_avail;
  logic fifo_valid, fifo_ready;
  slot_t fifo_slot;

  // Firmware may program more slots than this build has
  assign requested = 32'(slot_count_i);
  assign limit = (requested > NUM_SLOTS) ? CNT_W'(NUM_SLOTS) : CNT_W'(requested);
  assign fresh_avail = (fresh_q < limit);

  assign avail_o = fresh_avail || fifo_valid;
  assign slot_o = fresh_avail ? slot_t'(fresh_q) : fifo_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (clr_i) begin
      fresh_q <= '0;
    end else if (take_i && fresh_avail) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  tn_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (free_valid_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (free_slot_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(take_i && !fresh_avail),
      .out_data_o (fifo_slot),
      .count_o    (fifo_count)
  );

  // Checks
  `TN_ASSERT_IMPL(SlotTakeNeedsSlot, take_i, avail_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SlotFreeNoOverflow, free_valid_i, fifo_ready, clk_i, rst_ni)
  `TN_ASSERT(SlotFreeBelowHanded, fifo_count <= fresh_q, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SlotFreeInRange, free_valid_i, 32'(free_slot_i) < NUM_SLOTS, clk_i, rst_ni)

endmodule
