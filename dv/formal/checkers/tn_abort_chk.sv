// Abort slots, hits and cancel-one at the tn_cmd ports
//
// tn_ctl arms a slot with an SQID, a CID and the sequence number after the
// last I/O fetch, so only the I/O commands out at that moment can match, and
// closes it on a hit or once all of those have asked for completion. tn_cmd
// answers a slot with at most one hit, for one of those commands, and sends a
// cancel-one only for a command that was hit between its first and last chunk.
// A chunk counts as handed to tn_dma with its last piece (more clear).
// CTL_OWN and CMD_OWN say whose rules are asserted. The others are assumed.
module tn_abort_chk
  import tn_pkg::*;
#(
    parameter bit CTL_OWN = 1'b1,
    parameter bit CMD_OWN = 1'b1,
    // The search for a hit's command is costly for the solver, so a proof
    // harness can leave it to simulation and check a stronger form itself
    parameter bit TARGET  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Only tags, identities, lengths, chunk numbers and operations are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          sqe_valid_i,
    input logic                          sqe_ready_i,
    input sqe_msg_t                      sqe_i,
    input logic                          cpl_valid_i,
    input logic                          cpl_ready_i,
    input cpl_req_t                      cpl_i,
    input abort_slot_t [ABORT_SLOTS-1:0] slots_i,
    input logic                          hit_valid_i,
    input abort_hit_t                    hit_i,
    input logic                          prp_valid_i,
    input logic                          prp_ready_i,
    input prp_req_t                      prp_i,
    input logic                          dmac_valid_i,
    input logic                          dmac_ready_i,
    input dma_chunk_t                    dmac_i,
    input logic                          desc_valid_i,
    input be_desc_t                      desc_i,
    input logic                          cancel_valid_i,
    input logic                          cancel_ready_i,
    input tag_t                          cancel_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned COUNT_W = CHUNK_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // Per-command state, indexed by tag
  logic [NUM_TAGS-1:0] out_q, hit_q, owed_q, shown_q, taken_q;
  qid_t [NUM_TAGS-1:0] sqid_q;
  cid_t [NUM_TAGS-1:0] cid_q;
  seq_t [NUM_TAGS-1:0] seq_q;
  count_t [NUM_TAGS-1:0] total_q, sent_q;

  // Per-slot state
  logic [ABORT_SLOTS-1:0] armed_q, answered_q, may_close_q, target_q;
  abort_slot_t [ABORT_SLOTS-1:0] slot_q;
  logic [ABORT_SLOTS-1:0][NUM_TAGS-1:0] counted_q;

  seq_t next_seq_q;
  logic cleared_q, dmac_held_q;

  logic sqe_fire, io_fetch, cpl_fire, prp_fire, dmac_fire, chunk_fire, cancel_fire;
  logic [TIDX_W-1:0] sqe_idx, cpl_idx, prp_idx, dmac_idx, desc_idx, cancel_idx;

  assign sqe_fire = sqe_valid_i && sqe_ready_i;
  assign io_fetch = sqe_fire && (sqe_i.sqid != '0);
  assign cpl_fire = cpl_valid_i && cpl_ready_i;
  assign prp_fire = prp_valid_i && prp_ready_i;
  assign dmac_fire = dmac_valid_i && dmac_ready_i;
  assign chunk_fire = dmac_fire && !dmac_i.more;
  assign cancel_fire = cancel_valid_i && cancel_ready_i;
  assign sqe_idx = TIDX_W'(sqe_i.tag);
  assign cpl_idx = TIDX_W'(cpl_i.tag);
  assign prp_idx = TIDX_W'(prp_i.tag);
  assign dmac_idx = TIDX_W'(dmac_i.tag);
  assign desc_idx = TIDX_W'(desc_i.tag);
  assign cancel_idx = TIDX_W'(cancel_i);

  // Slots
  logic [ABORT_SLOTS-1:0] rise, fall;
  logic [ABORT_SLOTS-1:0][NUM_TAGS-1:0] counted_now;

  always_comb begin
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      rise[s] = slots_i[s].valid && !armed_q[s];
      fall[s] = armed_q[s] && !slots_i[s].valid;
      counted_now[s] = rise[s] ? out_q : counted_q[s];
    end
  end

  // Commands the hit can name: in flight, fetched before the slot was armed
  // and with its SQID and CID. Under the slot rules these are the commands the
  // slot counts, and the sequence compare is the one tn_cmd makes.
  logic [NUM_TAGS-1:0] hit_tags;
  abort_slot_t hit_slot;
  seq_t [NUM_TAGS-1:0] seq_gap;

  assign hit_slot = slots_i[hit_i.slot];

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      seq_gap[t] = seq_q[t] - hit_slot.seq;
      hit_tags[t] = hit_valid_i && out_q[t] && seq_gap[t][SEQ_W-1] && sqid_q[t] == hit_slot.sqid
          && cid_q[t] == hit_slot.cid;
    end
  end

  // Counted commands left after this cycle's completion request, and whether
  // an arming slot names one of them
  logic [ABORT_SLOTS-1:0][NUM_TAGS-1:0] left;
  logic [ABORT_SLOTS-1:0] answer, target_now;

  always_comb begin
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      left[s] = counted_now[s];
      if (cpl_fire) begin
        left[s][cpl_idx] = 1'b0;
      end
      answer[s] = hit_valid_i && hit_i.slot == ($bits(hit_i.slot))'(s);
      target_now[s] = 1'b0;
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        target_now[s] |= out_q[t] && sqid_q[t] == slots_i[s].sqid && cid_q[t] == slots_i[s].cid;
      end
    end
  end

  // A hit after a chunk went to tn_dma owes a cancel-one
  logic [NUM_TAGS-1:0] owed_now, hit_now;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      hit_now[t] = hit_q[t] || hit_tags[t];
      owed_now[t] = owed_q[t] || (hit_tags[t] && (sent_q[t] != '0
          || (dmac_valid_i && dmac_idx == TIDX_W'(t))));
    end
  end

  // Model update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      hit_q       <= '0;
      owed_q      <= '0;
      shown_q     <= '0;
      taken_q     <= '0;
      armed_q     <= '0;
      answered_q  <= '0;
      may_close_q <= '0;
      target_q    <= '0;
      counted_q   <= '0;
      next_seq_q  <= '0;
      cleared_q   <= 1'b0;
      dmac_held_q <= 1'b0;
    end else if (clr_i) begin
      out_q       <= '0;
      hit_q       <= '0;
      owed_q      <= '0;
      shown_q     <= '0;
      taken_q     <= '0;
      armed_q     <= '0;
      answered_q  <= '0;
      may_close_q <= '1;
      target_q    <= '0;
      counted_q   <= '0;
      next_seq_q  <= '0;
      cleared_q   <= 1'b1;
      dmac_held_q <= 1'b0;
    end else begin
      cleared_q   <= 1'b0;
      dmac_held_q <= dmac_valid_i && !dmac_ready_i;
      hit_q       <= hit_now;
      owed_q      <= owed_now;
      if (io_fetch) begin
        next_seq_q <= sqe_i.seq + 1'b1;
      end

      for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
        armed_q[s] <= slots_i[s].valid;
        counted_q[s] <= slots_i[s].valid ? left[s] : '0;
        answered_q[s] <= slots_i[s].valid && (answered_q[s] || answer[s]);
        may_close_q[s] <= answered_q[s] || answer[s] || left[s] == '0;
        if (rise[s]) begin
          target_q[s] <= target_now[s];
        end
      end

      if (cancel_valid_i) begin
        shown_q[cancel_idx] <= 1'b1;
      end
      if (cancel_fire) begin
        taken_q[cancel_idx] <= 1'b1;
      end
      if (cpl_fire) begin
        out_q[cpl_idx] <= 1'b0;
      end
      if (sqe_fire) begin
        out_q[sqe_idx]   <= io_fetch;
        hit_q[sqe_idx]   <= 1'b0;
        owed_q[sqe_idx]  <= 1'b0;
        shown_q[sqe_idx] <= 1'b0;
        taken_q[sqe_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      slot_q[s] <= slots_i[s];
    end
    if (prp_fire) begin
      total_q[prp_idx] <= count_t'((prp_i.length - 1'b1) >> PAGE_SHIFT) + 1'b1;
    end
    if (chunk_fire) begin
      sent_q[dmac_idx] <= sent_q[dmac_idx] + 1'b1;
    end
    if (sqe_fire) begin
      sqid_q[sqe_idx] <= sqe_i.sqid;
      cid_q[sqe_idx]  <= sqe_i.sqe[31:16];
      seq_q[sqe_idx]  <= sqe_i.seq;
      sent_q[sqe_idx] <= '0;
    end
  end

  // Slot rules of tn_ctl
  logic [ABORT_SLOTS-1:0] held_ok, arm_ok, close_ok;
  logic ctl_ok;

  always_comb begin
    for (int unsigned s = 0; s < ABORT_SLOTS; s++) begin
      held_ok[s]  = !armed_q[s] || !slots_i[s].valid || slots_i[s] == slot_q[s];
      arm_ok[s]   = !rise[s] || (slots_i[s].seq == next_seq_q && !cleared_q);
      close_ok[s] = !fall[s] || may_close_q[s];
    end
  end

  assign ctl_ok = (held_ok & arm_ok & close_ok) == '1;

  // Rules of tn_cmd
  logic hit_ok, target_ok, cpl_ok, cancel_ok, chunk_ok, desc_ok;
  logic status_good, cancel_dmac;
  count_t cancel_sent;

  assign status_good = status_is_ok(cpl_i.status);

  assign hit_ok = !hit_valid_i || (hit_slot.valid && !answered_q[hit_i.slot]);
  assign target_ok = !hit_valid_i || hit_tags != '0;

  // An aborted command never completes as a success, and never before its
  // cancel-one is taken. Command Abort Requested alone tells nothing, because
  // the back end may answer cancelled descriptors with it.
  assign cpl_ok = !cpl_fire || 32'(cpl_i.tag) >= NUM_TAGS || !out_q[cpl_idx]
      || ((!hit_now[cpl_idx] || !status_good) && (!owed_now[cpl_idx] || taken_q[cpl_idx]));

  assign cancel_dmac = dmac_valid_i && !dmac_i.more && dmac_idx == cancel_idx;
  assign cancel_sent = sent_q[cancel_idx] + count_t'(cancel_dmac);
  assign cancel_ok = !cancel_valid_i || (32'(cancel_i) < NUM_TAGS && out_q[cancel_idx]
      && owed_now[cancel_idx] && !taken_q[cancel_idx] && cancel_sent < total_q[cancel_idx]);

  // No chunk goes to tn_dma after the hit
  assign chunk_ok = !dmac_valid_i || dmac_held_q || !hit_q[dmac_idx];

  // Once the cancel-one is shown, only the write or dataset management chunks
  // already in tn_dma can still reach the back end
  assign desc_ok = !desc_valid_i || !(shown_q[desc_idx] || (cancel_valid_i
      && cancel_idx == desc_idx)) || ((desc_i.op == BE_WRITE || desc_i.op == BE_DSM)
      && count_t'(desc_i.chunk) < sent_q[desc_idx]);

  logic live;

  assign live = rst_ni && !clr_i;

`ifdef FORMAL
  if (CTL_OWN) begin : g_ctl_assert
    always_ff @(posedge clk_i) begin
      if (live) begin
        SlotRules : assert (ctl_ok);
      end
    end
  end else begin : g_ctl_assume
    always_comb begin
      if (live) begin
        assume (ctl_ok);
      end
    end
  end

  if (CMD_OWN) begin : g_cmd_assert
    always_ff @(posedge clk_i) begin
      if (live) begin
        HitOnArmedSlot : assert (hit_ok);
        if (TARGET) begin
          HitForCounted : assert (target_ok);
        end
        AbortedCplAfterCancel : assert (cpl_ok);
        CancelBeforeLastChunk : assert (cancel_ok);
        NoChunkAfterHit : assert (chunk_ok);
        NoReadAfterCancel : assert (desc_ok);
      end
    end
  end else begin : g_cmd_assume
    always_comb begin
      if (live) begin
        assume (hit_ok && target_ok && cpl_ok && cancel_ok && chunk_ok && desc_ok);
      end
    end
  end
`else
  SlotRules :
  assert property (@(posedge clk_i) disable iff (!live) ctl_ok);
  HitOnArmedSlot :
  assert property (@(posedge clk_i) disable iff (!live) hit_ok);
  HitForCounted :
  assert property (@(posedge clk_i) disable iff (!live) target_ok);
  AbortedCplAfterCancel :
  assert property (@(posedge clk_i) disable iff (!live) cpl_ok);
  CancelBeforeLastChunk :
  assert property (@(posedge clk_i) disable iff (!live) cancel_ok);
  NoChunkAfterHit :
  assert property (@(posedge clk_i) disable iff (!live) chunk_ok);
  NoReadAfterCancel :
  assert property (@(posedge clk_i) disable iff (!live) desc_ok);

  CoverHitWithCancel :
  cover property (@(posedge clk_i) disable iff (!live) cancel_fire);
  CoverHitNoChunk :
  cover property (@(posedge clk_i) disable iff (!live) hit_tags != '0 && (hit_tags & owed_now) == '0);
  CoverMiss :
  cover property (@(posedge clk_i) disable iff (!live) (fall & ~answered_q & target_q) != '0);
`endif

endmodule
