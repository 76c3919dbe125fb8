// Slot-to-host pieces, their pool and the dgo walker
//
// The first piece of a c2h chunk is kept in the per-slot descriptor RAM, and
// every further piece in a pool entry taken from a free list. Each stored
// piece that has a successor already names the pool entry that successor will
// use, so a chunk is a linked list from its slot. A dgo walks that list in
// order, handing each piece to the mover for a move, or only freeing the
// entries for a drop, which ends with its own event.
module tn_dma_pool
  import tn_pkg::*;
#(
    parameter int unsigned POOL_DEPTH = 512,
    localparam int unsigned POOL_W = $clog2(POOL_DEPTH),
    localparam int unsigned FREE_W = $clog2(POOL_DEPTH + 1)
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    clr_i,
    input  logic    ret_i,
    output logic    busy_o,
    output logic    idle_o,
    input  logic    move_en_i,
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  slot_t   in_slot_i,
    input  hseg_t   in_seg0_i,
    input  hseg_t   in_seg1_i,
    input  baddr_t  in_base_i,
    input  logic    in_more_i,
    input  logic    dgo_valid_i,
    output logic    dgo_ready_o,
    input  dma_go_t dgo_i,

    output logic   piece_valid_o,
    input  logic   piece_ready_i,
    output slot_t  piece_slot_o,
    output hseg_t  piece_seg0_o,
    output hseg_t  piece_seg1_o,
    output baddr_t piece_base_o,
    output logic   piece_more_o,

    output logic  drop_valid_o,
    input  logic  drop_ready_i,
    output slot_t drop_slot_o
);

  `include "tn_assert.svh"

  localparam int unsigned SIDX_W = $clog2(NUM_SLOTS);
  localparam int unsigned PAGE_W = BADDR_W - PAGE_SHIFT;
  localparam int unsigned QUEUE_W = $clog2(NUM_SLOTS + 1);

  typedef logic [POOL_W-1:0] pool_idx_t;

  typedef struct packed {
    hseg_t     seg0;
    hseg_t     seg1;
    baddr_t    base;
    logic      more;
    pool_idx_t next;
  } desc_t;

  // Pieces after the first share its buffer page, so only the offset is kept
  typedef struct packed {
    hseg_t                 seg0;
    hseg_t                 seg1;
    logic [PAGE_SHIFT-1:0] offset;
    logic                  more;
    pool_idx_t             next;
  } piece_t;

  localparam dma_go_t GO_CONTROL = '{slot: '0, drop: 1'b1};

  // ------------------------------------------------------------------
  // Free list
  // ------------------------------------------------------------------
  // After a clear every entry is handed out once from a counter, and freed
  // entries are reused from a FIFO, so the clear takes one cycle.
  logic [FREE_W-1:0] fresh_q;
  logic fresh_avail;
  logic alloc_avail;
  pool_idx_t alloc_idx;
  logic alloc;
  logic freed;
  pool_idx_t freed_idx;
  logic reuse_valid;
  logic reuse_ready;
  pool_idx_t reuse_idx;
  logic [$clog2(POOL_DEPTH + 3)-1:0] reuse_count;
  logic reuse_busy;
  logic [FREE_W-1:0] free_count;

  assign fresh_avail = (fresh_q < FREE_W'(POOL_DEPTH));
  assign alloc_avail = fresh_avail || reuse_valid;
  assign alloc_idx   = fresh_avail ? pool_idx_t'(fresh_q) : reuse_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (clr_i) begin
      fresh_q <= '0;
    end else if (alloc && fresh_avail) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // The free count gives the pool state, so the empty flag is left open
  /* verilator lint_off PINCONNECTEMPTY */
  // slang lint_off empty-output-connection
  tn_ram_fifo #(
      .WIDTH(POOL_W),
      .DEPTH(POOL_DEPTH)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .ret_i      (ret_i),
      .in_valid_i (freed),
      .in_ready_o (reuse_ready),
      .in_data_i  (freed_idx),
      .out_valid_o(reuse_valid),
      .out_ready_i(alloc && !fresh_avail),
      .out_data_o (reuse_idx),
      .count_o    (reuse_count),
      .empty_o    (),
      .busy_o     (reuse_busy)
  );
  // slang lint_on empty-output-connection
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_count = FREE_W'(POOL_DEPTH - 32'(fresh_q) + 32'(reuse_count));

  // ------------------------------------------------------------------
  // Piece intake
  // ------------------------------------------------------------------
  // While moves are stopped a piece is taken at once and not kept. The list
  // it belongs to is closed with an empty piece instead, so a later drop of
  // the slot still finds a whole list to free.
  logic open_q;
  logic dead_q;
  pool_idx_t tail_q;
  logic keep;
  logic in_take;
  logic desc_we;
  logic pool_we;
  desc_t desc_in;
  piece_t pool_in;

  assign keep = move_en_i && !(open_q && dead_q);
  assign in_ready_o = !(keep && in_more_i) || alloc_avail;
  assign in_take = in_valid_i && in_ready_o;
  assign alloc = in_take && keep && in_more_i;

  assign desc_we = in_take && !open_q;
  assign pool_we = in_take && open_q && !dead_q;

  always_comb begin
    desc_in = '{
        seg0: in_seg0_i,
        seg1: in_seg1_i,
        base: in_base_i,
        more: alloc,
        next: alloc_idx
    };
    pool_in = '{
        seg0: in_seg0_i,
        seg1: in_seg1_i,
        offset: in_base_i[PAGE_SHIFT-1:0],
        more: alloc,
        next: alloc_idx
    };
    if (!keep) begin
      desc_in.seg0 = '0;
      desc_in.seg1 = '0;
      pool_in.seg0 = '0;
      pool_in.seg1 = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      dead_q <= 1'b0;
    end else if (clr_i) begin
      open_q <= 1'b0;
      dead_q <= 1'b0;
    end else if (in_take) begin
      open_q <= in_more_i;
      dead_q <= in_more_i && !keep;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      tail_q <= alloc_idx;
    end
  end

  // ------------------------------------------------------------------
  // Moves and drops waiting for the walker
  // ------------------------------------------------------------------
  // Every dgo is taken at once, into a queue with room for one per slot. A
  // dgo held back by the walker would hold a back-end read response in
  // tn_cmd, and a back end that takes no descriptor while a response waits
  // would then never take the write descriptor that frees our event path.
  logic queue_valid;
  dma_go_t queue_head;
  logic queue_take;
  logic [QUEUE_W-1:0] queue_count;

  tn_fifo #(
      .WIDTH     ($bits(dma_go_t)),
      .DEPTH     (NUM_SLOTS),
      .RESET_MASK(GO_CONTROL)
  ) u_go_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (dgo_valid_i),
      .in_ready_o (dgo_ready_o),
      .in_data_i  (dgo_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_take),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // ------------------------------------------------------------------
  // Walker
  // ------------------------------------------------------------------
  // A piece is read into the RAM output, and its successor is read only once
  // it has been taken, from a register loaded with its next index. That keeps
  // the RAM output off the read address, at two cycles a piece.
  logic out_valid_q;
  logic out_pool_q;
  pool_idx_t out_idx_q;
  logic walk_pending_q;
  pool_idx_t walk_next_q;
  slot_t walk_slot_q;
  logic walk_drop_q;
  logic [PAGE_W-1:0] walk_page_q;
  logic drop_valid_q;
  slot_t drop_slot_q;

  desc_t desc_out;
  piece_t pool_out;
  hseg_t cur_seg0;
  hseg_t cur_seg1;
  baddr_t cur_base;
  logic cur_more;
  pool_idx_t cur_next;
  logic pool_re;
  logic consume;

  assign queue_take = queue_valid && !out_valid_q && !walk_pending_q;
  assign pool_re = walk_pending_q && !out_valid_q;

  always_comb begin
    if (out_pool_q) begin
      cur_seg0 = pool_out.seg0;
      cur_seg1 = pool_out.seg1;
      cur_base = {walk_page_q, pool_out.offset};
      cur_more = pool_out.more;
      cur_next = pool_out.next;
    end else begin
      cur_seg0 = desc_out.seg0;
      cur_seg1 = desc_out.seg1;
      cur_base = desc_out.base;
      cur_more = desc_out.more;
      cur_next = desc_out.next;
    end
  end

  // A drop's last piece waits for the event register
  assign consume = out_valid_q
      && (walk_drop_q ? (cur_more || !drop_valid_q || drop_ready_i) : piece_ready_i);
  assign freed = consume && out_pool_q;
  assign freed_idx = out_idx_q;

  tn_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (desc_we && !ret_i),
      .waddr_i(in_slot_i[SIDX_W-1:0]),
      .wdata_i(desc_in),
      .re_i   (queue_take && !ret_i),
      .raddr_i(queue_head.slot[SIDX_W-1:0]),
      .rdata_o(desc_out)
  );

  tn_ram_1r1w #(
      .DEPTH(POOL_DEPTH),
      .WIDTH($bits(piece_t))
  ) u_pool (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (pool_we && !ret_i),
      .waddr_i(tail_q),
      .wdata_i(pool_in),
      .re_i   (pool_re && !ret_i),
      .raddr_i(walk_next_q),
      .rdata_o(pool_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_pool_q <= 1'b0;
      walk_pending_q <= 1'b0;
      walk_drop_q <= 1'b0;
      drop_valid_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q <= 1'b0;
      out_pool_q <= 1'b0;
      walk_pending_q <= 1'b0;
      walk_drop_q <= 1'b0;
      drop_valid_q <= 1'b0;
    end else begin
      if (queue_take) begin
        out_valid_q <= 1'b1;
        out_pool_q  <= 1'b0;
        walk_drop_q <= queue_head.drop;
      end else if (pool_re) begin
        out_valid_q <= 1'b1;
        out_pool_q <= 1'b1;
        walk_pending_q <= 1'b0;
      end else if (consume) begin
        out_valid_q <= 1'b0;
        walk_pending_q <= cur_more;
      end

      if (drop_valid_q && drop_ready_i) begin
        drop_valid_q <= 1'b0;
      end
      if (consume && walk_drop_q && !cur_more) begin
        drop_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_take) begin
      walk_slot_q <= queue_head.slot;
    end
    if (pool_re) begin
      out_idx_q <= walk_next_q;
    end
    if (consume) begin
      walk_next_q <= cur_next;
      walk_page_q <= cur_base[BADDR_W-1:PAGE_SHIFT];
    end
    if (consume && walk_drop_q && !cur_more) begin
      drop_slot_q <= walk_slot_q;
    end
  end

  assign piece_valid_o = out_valid_q && !walk_drop_q;
  assign piece_slot_o = walk_slot_q;
  assign piece_seg0_o = cur_seg0;
  assign piece_seg1_o = cur_seg1;
  assign piece_base_o = cur_base;
  assign piece_more_o = cur_more;

  assign drop_valid_o = drop_valid_q;
  assign drop_slot_o = drop_slot_q;

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  assign busy_o = queue_valid || out_valid_q || walk_pending_q || drop_valid_q || reuse_busy;
  assign idle_o = (queue_count == '0) && !out_valid_q && !walk_pending_q && !drop_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(PieceStable, piece_valid_o, piece_ready_i, {
                       piece_slot_o, piece_seg0_o, piece_seg1_o, piece_base_o, piece_more_o},
                       clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DropStable, drop_valid_o, drop_ready_i, drop_slot_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(DgoQueueHasRoom, dgo_valid_i, dgo_ready_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(AllocHasEntry, alloc, alloc_avail, clk_i, rst_ni)
  `TN_ASSERT_IMPL(FreeHasRoom, freed, reuse_ready, clk_i, rst_ni)
  `TN_ASSERT(FreeBelowHanded, 32'(reuse_count) <= 32'(fresh_q), clk_i, rst_ni)
  `TN_ASSERT_IMPL(InSlotInRange, in_valid_i, 32'(in_slot_i) < NUM_SLOTS, clk_i, rst_ni)
  `TN_ASSERT(FreeCountInRange, free_count <= FREE_W'(POOL_DEPTH), clk_i, rst_ni)
  `TN_ASSERT_IMPL(FreedWasHanded, freed, FREE_W'(freed_idx) < fresh_q, clk_i, rst_ni)
  `TN_ASSERT_IMPL(MovePieceHasData, piece_valid_o,
                  (piece_seg0_o.len != '0) || (piece_seg1_o.len != '0), clk_i, rst_ni)

  // Coverage
  `TN_COVER(PoolFullPieceWaits, in_valid_i && !in_ready_o, clk_i, rst_ni)
  `TN_COVER(PoolMovePiece, consume && out_pool_q && !walk_drop_q, clk_i, rst_ni)
  `TN_COVER(PoolDropFreesPiece, freed && walk_drop_q, clk_i, rst_ni)
  `TN_COVER(PoolPieceDroppedStopped, in_take && !move_en_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Entries handed out and not yet freed, kept for the checks only
  logic [POOL_DEPTH-1:0] handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else if (clr_i) begin
      handed_q <= '0;
    end else begin
      if (freed) begin
        handed_q[freed_idx] <= 1'b0;
      end
      if (alloc) begin
        handed_q[alloc_idx] <= 1'b1;
      end
    end
  end

  `TN_ASSERT_IMPL(NoDoubleHandOut, alloc, !handed_q[alloc_idx], clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(NoDoubleFree, freed, handed_q[freed_idx], clk_i, rst_ni && !clr_i)
  `TN_ASSERT(FreeCountMatches, 32'(free_count) + unsigned'($countones(handed_q)) == POOL_DEPTH,
             clk_i, rst_ni && !clr_i)
`endif

endmodule
