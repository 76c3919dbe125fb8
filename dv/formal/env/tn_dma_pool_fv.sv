// Proof harness for the c2h piece pool of tn_dma: free pieces, moves, drops and clears
module tn_dma_pool_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic move_en_i,

    input logic  in_valid_i,
    input slot_t in_slot_i,
    input logic  in_more_i,

    input logic    dgo_valid_i,
    input dma_go_t dgo_i,

    input logic piece_ready_i,
    input logic drop_ready_i
);

  // Two entries, so a chunk of three pieces fills the pool and the free
  // list is reused within the depth
  localparam int unsigned POOL_DEPTH = 2;
  localparam int unsigned FREE_W = $clog2(POOL_DEPTH + 1);
  localparam int unsigned SIDX_W = $clog2(NUM_SLOTS);

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_ENTERING,
    SLOT_FILLED,
    SLOT_GOING
  } slot_state_e;

  // Outputs of the unit
  logic busy, idle, in_ready, dgo_ready;
  logic piece_valid, piece_more, drop_valid;
  slot_t piece_slot, drop_slot;
  hseg_t piece_seg0, piece_seg1;
  baddr_t piece_base;

  // Piece contents do not steer the pool, so they are held at zero
  tn_dma_pool #(
      .POOL_DEPTH(POOL_DEPTH)
  ) u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .ret_i        (1'b0),
      .busy_o       (busy),
      .idle_o       (idle),
      .move_en_i    (move_en_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready),
      .in_slot_i    (in_slot_i),
      .in_seg0_i    ('0),
      .in_seg1_i    ('0),
      .in_base_i    ('0),
      .in_more_i    (in_more_i),
      .dgo_valid_i  (dgo_valid_i),
      .dgo_ready_o  (dgo_ready),
      .dgo_i        (dgo_i),
      .piece_valid_o(piece_valid),
      .piece_ready_i(piece_ready_i),
      .piece_slot_o (piece_slot),
      .piece_seg0_o (piece_seg0),
      .piece_seg1_o (piece_seg1),
      .piece_base_o (piece_base),
      .piece_more_o (piece_more),
      .drop_valid_o (drop_valid),
      .drop_ready_i (drop_ready_i),
      .drop_slot_o  (drop_slot)
  );

  logic move_end, drop_end;

  assign move_end = piece_valid && piece_ready_i && !piece_more;
  assign drop_end = drop_valid && drop_ready_i;

  tn_pool_chk #(
      .POOL_DEPTH(POOL_DEPTH)
  ) u_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .alloc_i     (u_pool.alloc),
      .alloc_idx_i (u_pool.alloc_idx),
      .alloc_slot_i(in_slot_i),
      .free_i      (u_pool.freed),
      .free_idx_i  (u_pool.freed_idx),
      .walk_slot_i (u_pool.walk_slot_q),
      .move_end_i  (move_end),
      .move_slot_i (piece_slot),
      .drop_end_i  (drop_end),
      .drop_slot_i (drop_slot),
      .free_count_i(u_pool.free_count)
  );

  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  tn_fv_hold #($bits(
      slot_t
  ) + 1) u_hold_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(in_valid_i),
      .ready_i(in_ready),
      .data_i ({in_slot_i, in_more_i})
  );

  // ------------------------------------------------------------------
  // Slot life as tn_cmd keeps it
  // ------------------------------------------------------------------
  // The pieces of a chunk come back to back on one slot. Its one dgo, a
  // move or a drop, comes after the last piece, and the slot takes a new
  // chunk only after the move's last piece or the drop's event.
  slot_state_e state_q[NUM_SLOTS];
  logic open_q;
  slot_t open_slot_q;
  logic in_take, dgo_take;

  assign in_take  = in_valid_i && in_ready;
  assign dgo_take = dgo_valid_i && dgo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        state_q[s] <= SLOT_IDLE;
      end
    end else if (clr_i) begin
      open_q <= 1'b0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        state_q[s] <= SLOT_IDLE;
      end
    end else begin
      if (in_take) begin
        open_q <= in_more_i;
        state_q[SIDX_W'(in_slot_i)] <= in_more_i ? SLOT_ENTERING : SLOT_FILLED;
      end
      if (dgo_take) begin
        state_q[SIDX_W'(dgo_i.slot)] <= SLOT_GOING;
      end
      if (move_end) begin
        state_q[SIDX_W'(piece_slot)] <= SLOT_IDLE;
      end
      if (drop_end) begin
        state_q[SIDX_W'(drop_slot)] <= SLOT_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      open_slot_q <= in_slot_i;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni && !clr_i) begin
      // Two slots reach a deeper bound than eight, and two chunks can
      // still share the pool and interleave their walks
      assume (!in_valid_i || 32'(in_slot_i) < 2);
      assume (!dgo_valid_i || 32'(dgo_i.slot) < 2);
      assume (!in_valid_i || (open_q ? in_slot_i == open_slot_q
                                     : state_q[SIDX_W'(in_slot_i)] == SLOT_IDLE));
      assume (!dgo_valid_i || state_q[SIDX_W'(dgo_i.slot)] == SLOT_FILLED);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      CoverPoolFull : cover (in_valid_i && !in_ready && u_pool.free_count == '0);
      CoverReuse : cover (u_pool.alloc && !u_pool.fresh_avail);
      CoverDropFrees : cover (drop_end && u_chk.held_count_q == '0 && u_pool.fresh_q == FREE_W'(2));
      CoverMoveEnds : cover (move_end && u_pool.out_pool_q);
    end
    if (rst_ni) begin
      CoverClearHeld : cover (clr_i && u_chk.held_count_q == FREE_W'(2));
    end
  end
`endif

endmodule
