// Miter of an unchanged and a faulty tn_dma_pool
module tn_dma_pool_miter
  import tn_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    clr_i,
    input logic    ret_i,
    input logic    move_en_i,
    input logic    in_valid_i,
    input slot_t   in_slot_i,
    input hseg_t   in_seg0_i,
    input hseg_t   in_seg1_i,
    input baddr_t  in_base_i,
    input logic    in_more_i,
    input logic    dgo_valid_i,
    input dma_go_t dgo_i,
    input logic    piece_ready_i,
    input logic    drop_ready_i
);

  // A small pool, so the RAM copies stay small for the solver
  localparam int unsigned POOL_DEPTH = 4;

  typedef struct packed {
    logic   busy;
    logic   idle;
    logic   in_ready;
    logic   dgo_ready;
    logic   piece_valid;
    slot_t  piece_slot;
    hseg_t  piece_seg0;
    hseg_t  piece_seg1;
    baddr_t piece_base;
    logic   piece_more;
    logic   drop_valid;
    slot_t  drop_slot;
  } outputs_t;

  outputs_t gold_out, gate_out;

  tn_dma_pool #(
      .POOL_DEPTH(POOL_DEPTH)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .ret_i        (ret_i),
      .busy_o       (gold_out.busy),
      .idle_o       (gold_out.idle),
      .move_en_i    (move_en_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (gold_out.in_ready),
      .in_slot_i    (in_slot_i),
      .in_seg0_i    (in_seg0_i),
      .in_seg1_i    (in_seg1_i),
      .in_base_i    (in_base_i),
      .in_more_i    (in_more_i),
      .dgo_valid_i  (dgo_valid_i),
      .dgo_ready_o  (gold_out.dgo_ready),
      .dgo_i        (dgo_i),
      .piece_valid_o(gold_out.piece_valid),
      .piece_ready_i(piece_ready_i),
      .piece_slot_o (gold_out.piece_slot),
      .piece_seg0_o (gold_out.piece_seg0),
      .piece_seg1_o (gold_out.piece_seg1),
      .piece_base_o (gold_out.piece_base),
      .piece_more_o (gold_out.piece_more),
      .drop_valid_o (gold_out.drop_valid),
      .drop_ready_i (drop_ready_i),
      .drop_slot_o  (gold_out.drop_slot)
  );

  tn_dma_pool #(
      .POOL_DEPTH(POOL_DEPTH)
  ) u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .ret_i        (ret_i),
      .busy_o       (gate_out.busy),
      .idle_o       (gate_out.idle),
      .move_en_i    (move_en_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (gate_out.in_ready),
      .in_slot_i    (in_slot_i),
      .in_seg0_i    (in_seg0_i),
      .in_seg1_i    (in_seg1_i),
      .in_base_i    (in_base_i),
      .in_more_i    (in_more_i),
      .dgo_valid_i  (dgo_valid_i),
      .dgo_ready_o  (gate_out.dgo_ready),
      .dgo_i        (dgo_i),
      .piece_valid_o(gate_out.piece_valid),
      .piece_ready_i(piece_ready_i),
      .piece_slot_o (gate_out.piece_slot),
      .piece_seg0_o (gate_out.piece_seg0),
      .piece_seg1_o (gate_out.piece_seg1),
      .piece_base_o (gate_out.piece_base),
      .piece_more_o (gate_out.piece_more),
      .drop_valid_o (gate_out.drop_valid),
      .drop_ready_i (drop_ready_i),
      .drop_slot_o  (gate_out.drop_slot)
  );

  // Reset in the first cycle, and at any time after it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // State that must match, out_pool_q apart
  logic same_state;

  always_comb begin
    same_state = (u_gold.fresh_q == u_gate.fresh_q) && (u_gold.open_q == u_gate.open_q)
        && (u_gold.dead_q == u_gate.dead_q) && (u_gold.tail_q == u_gate.tail_q)
        && (u_gold.out_valid_q == u_gate.out_valid_q) && (u_gold.out_idx_q == u_gate.out_idx_q)
        && (u_gold.walk_pending_q == u_gate.walk_pending_q)
        && (u_gold.walk_next_q == u_gate.walk_next_q) && (u_gold.walk_slot_q == u_gate.walk_slot_q)
        && (u_gold.walk_drop_q == u_gate.walk_drop_q) && (u_gold.walk_page_q == u_gate.walk_page_q)
        && (u_gold.drop_valid_q == u_gate.drop_valid_q)
        && (u_gold.drop_slot_q == u_gate.drop_slot_q)
        && (u_gold.u_free.wptr_q == u_gate.u_free.wptr_q)
        && (u_gold.u_free.rptr_q == u_gate.u_free.rptr_q)
        && (u_gold.u_free.ram_count_q == u_gate.u_free.ram_count_q)
        && (u_gold.u_free.read_pending_q == u_gate.u_free.read_pending_q)
        && (u_gold.u_free.u_ram.g_flop.rdata_q == u_gate.u_free.u_ram.g_flop.rdata_q)
        && (u_gold.u_free.u_out.wptr_q == u_gate.u_free.u_out.wptr_q)
        && (u_gold.u_free.u_out.rptr_q == u_gate.u_free.u_out.rptr_q)
        && (u_gold.u_free.u_out.count_q == u_gate.u_free.u_out.count_q)
        && (u_gold.u_go_fifo.wptr_q == u_gate.u_go_fifo.wptr_q)
        && (u_gold.u_go_fifo.rptr_q == u_gate.u_go_fifo.rptr_q)
        && (u_gold.u_go_fifo.count_q == u_gate.u_go_fifo.count_q)
        && (u_gold.u_desc.g_flop.rdata_q == u_gate.u_desc.g_flop.rdata_q)
        && (u_gold.u_pool.g_flop.rdata_q == u_gate.u_pool.g_flop.rdata_q);
    for (int i = 0; i < int'(POOL_DEPTH); i++) begin
      same_state = same_state
          && (u_gold.u_free.u_ram.g_flop.mem_q[i] == u_gate.u_free.u_ram.g_flop.mem_q[i])
          && (u_gold.u_pool.g_flop.mem_q[i] == u_gate.u_pool.g_flop.mem_q[i]);
    end
    for (int i = 0; i < 2; i++) begin
      same_state = same_state && (u_gold.u_free.u_out.mem_q[i] == u_gate.u_free.u_out.mem_q[i]);
    end
    for (int i = 0; i < int'(NUM_SLOTS); i++) begin
      same_state = same_state && (u_gold.u_desc.g_flop.mem_q[i] == u_gate.u_desc.g_flop.mem_q[i])
          && (u_gold.u_go_fifo.mem_q[i] == u_gate.u_go_fifo.mem_q[i])
          && (u_gold.u_go_fifo.mem_reset_q[i] == u_gate.u_go_fifo.mem_reset_q[i]);
    end
  end

  // The walker reads out_pool_q only while it holds a piece or is about to read one
  logic walking;

  assign walking = u_gold.out_valid_q || u_gold.walk_pending_q;

  always_comb begin
    // Both copies start with the same power-up values
    if (!started_q) begin
      assume (same_state);
      assume (!rst_ni);
    end

    if (started_q) begin
      assert (gold_out.busy == gate_out.busy);
      assert (gold_out.idle == gate_out.idle);
      assert (gold_out.in_ready == gate_out.in_ready);
      assert (gold_out.dgo_ready == gate_out.dgo_ready);
      assert (gold_out.piece_valid == gate_out.piece_valid);
      assert (gold_out.drop_valid == gate_out.drop_valid);
      assert (gold_out.drop_slot == gate_out.drop_slot);
      assert (!gold_out.piece_valid || gold_out == gate_out);
      assert (same_state);

      // Helper for the induction
      assert (!walking || (u_gold.out_pool_q == u_gate.out_pool_q));
    end
  end

endmodule

// The gate copy comes from the gate library, and the library blocks of both
// copies from the unchanged tree
config tn_dma_pool_equiv;
  design work.tn_dma_pool_miter;
  default liblist work gate;
  instance tn_dma_pool_miter.u_gate use gate.tn_dma_pool;
endconfig
