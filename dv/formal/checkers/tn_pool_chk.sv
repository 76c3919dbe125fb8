// Every piece pool entry is freed exactly once, inside tn_dma_pool
//
// Each entry is free or held by the slot whose chunk took it. An entry is
// handed out only while free, freed only while held and only by the walk of
// its own slot, and when a slot's walk ends (the mover takes its last piece,
// or its drop event is taken) the slot holds no entry. The unit's free count
// must match. A clear frees every entry.
module tn_pool_chk
  import tn_pkg::*;
#(
    parameter int unsigned POOL_DEPTH = 512,
    localparam int unsigned POOL_W = $clog2(POOL_DEPTH),
    localparam int unsigned FREE_W = $clog2(POOL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic               alloc_i,
    input logic  [POOL_W-1:0] alloc_idx_i,
    input slot_t              alloc_slot_i,
    input logic               free_i,
    input logic  [POOL_W-1:0] free_idx_i,
    input slot_t              walk_slot_i,
    input logic               move_end_i,
    input slot_t              move_slot_i,
    input logic               drop_end_i,
    input slot_t              drop_slot_i,
    input logic  [FREE_W-1:0] free_count_i
);

  localparam int unsigned SIDX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;

  typedef logic [SIDX_W-1:0] sidx_t;

  logic [POOL_DEPTH-1:0] held_q;
  sidx_t [POOL_DEPTH-1:0] owner_q;
  logic [FREE_W-1:0] held_count_q;
  logic [FREE_W-1:0] slot_count_q[NUM_SLOTS];

  sidx_t alloc_slot;
  sidx_t free_owner;
  logic alloc_ok;
  logic free_ok;
  logic free_own_walk;
  logic move_ok;
  logic drop_ok;
  logic count_ok;

  assign alloc_slot = sidx_t'(alloc_slot_i);
  assign free_owner = owner_q[free_idx_i];

  // A slot's count after this cycle's free
  function automatic logic [FREE_W-1:0] left(sidx_t slot);
    return slot_count_q[slot] - FREE_W'(free_i && held_q[free_idx_i] && free_owner == slot);
  endfunction

  assign alloc_ok = !held_q[alloc_idx_i];
  assign free_ok = held_q[free_idx_i];
  assign free_own_walk = free_owner == sidx_t'(walk_slot_i);
  assign move_ok = left(sidx_t'(move_slot_i)) == '0;
  assign drop_ok = left(sidx_t'(drop_slot_i)) == '0;
  assign count_ok = free_count_i == FREE_W'(POOL_DEPTH) - held_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_count_q <= '0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        slot_count_q[s] <= '0;
      end
    end else if (clr_i) begin
      held_q <= '0;
      held_count_q <= '0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        slot_count_q[s] <= '0;
      end
    end else begin
      if (free_i) begin
        held_q[free_idx_i] <= 1'b0;
      end
      if (alloc_i) begin
        held_q[alloc_idx_i] <= 1'b1;
      end
      held_count_q <= held_count_q + FREE_W'(alloc_i) - FREE_W'(free_i && free_ok);
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        slot_count_q[s] <= slot_count_q[s] + FREE_W'(alloc_i && alloc_slot == sidx_t'(s))
            - FREE_W'(free_i && free_ok && free_owner == sidx_t'(s));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      owner_q[alloc_idx_i] <= alloc_slot;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      PoolAllocFree : assert (!alloc_i || alloc_ok);
      PoolFreeHeld : assert (!free_i || free_ok);
      PoolFreeByOwner : assert (!free_i || free_own_walk);
      PoolMoveLeavesNone : assert (!move_end_i || move_ok);
      PoolDropLeavesNone : assert (!drop_end_i || drop_ok);
      PoolFreeCount : assert (count_ok);
    end
  end
`else
  PoolAllocFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) alloc_i |-> alloc_ok);
  PoolFreeHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) free_i |-> free_ok);
  PoolFreeByOwner :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) free_i |-> free_own_walk);
  PoolMoveLeavesNone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) move_end_i |-> move_ok);
  PoolDropLeavesNone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) drop_end_i |-> drop_ok);
  PoolFreeCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) count_ok);
`endif

endmodule
