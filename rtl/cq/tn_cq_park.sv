// Per-CQ park lists and the drain picker
//
// A parked completion keeps its record (status, DW0) at its tag in the
// record RAM and is linked to the tail of its CQ's list through the link RAM.
// A drain event marks the CQ drain-ready, and the picker then offers the
// list head of one ready CQ at a time, leaving it linked until its post has
// succeeded. Appends and unlinks both come from the resolve stage, one per
// cycle, so a list never sees both in the same cycle.
module tn_cq_park
  import tn_pkg::*;
#(
    parameter int unsigned RECORD_W = $bits(status_t) + 32
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clr_i,
    input  logic                ret_i,
    input  logic                cpl_en_i,
    output logic                busy_o,
    output logic                idle_o,
    // Drain events from the queue table
    input  logic                drain_valid_i,
    input  qid_t                drain_qid_i,
    // Resolve stage
    input  logic                append_valid_i,
    input  qid_t                append_cq_i,
    input  tag_t                append_tag_i,
    input  logic [RECORD_W-1:0] append_record_i,
    input  logic                unlink_valid_i,
    input  qid_t                unlink_cq_i,
    input  tag_t                unlink_tag_i,
    input  logic                fail_valid_i,
    input  qid_t                fail_cq_i,
    // Drain pick, taken by the select stage
    output logic                pick_valid_o,
    output tag_t                pick_tag_o,
    input  logic                pick_take_i,
    output logic [RECORD_W-1:0] record_o,
    // Status
    output logic [   NUM_Q-1:0] nonempty_o,
    output logic [     TAG_W:0] count_o
);

  `include "tn_assert.svh"

  localparam int unsigned CQ_IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAGS);

  logic [NUM_Q-1:0] nonempty_q, nonempty_d;
  logic [NUM_Q-1:0] ready_q, ready_d;
  logic [NUM_Q-1:0] busy_q, busy_d;
  logic [NUM_Q-1:0] seen_q, seen_d;
  tag_t [NUM_Q-1:0] head_q, head_d;
  tag_t [NUM_Q-1:0] tail_q, tail_d;
  logic [TAG_W:0] count_q, count_d;
  logic pick_valid_q, pick_valid_d;
  qid_t pick_cq_q, pick_cq_d;
  tag_t pick_tag_q, pick_tag_d;
  logic update_q, update_d;
  qid_t update_cq_q, update_cq_d;

  logic [NUM_Q-1:0] eligible;
  logic picker_valid;
  logic [CQ_IDX_W-1:0] picker_index;
  logic pick_load;

  logic link_we;
  tag_t link_waddr;
  logic link_re;
  tag_t link_raddr;
  tag_t link_rdata;

  logic last_entry;

  // Drain picker
  assign eligible  = nonempty_q & ready_q & ~busy_q & {NUM_Q{cpl_en_i}};
  assign pick_load = picker_valid && (!pick_valid_q || pick_take_i);

  tn_cq_pick #(
      .WIDTH(NUM_Q)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clr_i    (clr_i),
      .request_i(eligible),
      .advance_i(pick_load),
      .valid_o  (picker_valid),
      .index_o  (picker_index)
  );

  // Link and record RAMs
  assign link_we = append_valid_i && nonempty_q[append_cq_i[CQ_IDX_W-1:0]];
  assign link_waddr = tail_q[append_cq_i[CQ_IDX_W-1:0]];
  assign last_entry = (head_q[unlink_cq_i[CQ_IDX_W-1:0]] == tail_q[unlink_cq_i[CQ_IDX_W-1:0]]);
  assign link_re = unlink_valid_i && !last_entry;
  assign link_raddr = head_q[unlink_cq_i[CQ_IDX_W-1:0]];

  tn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (link_we),
      .waddr_i(TAG_IDX_W'(link_waddr)),
      .wdata_i(append_tag_i),
      .re_i   (link_re),
      .raddr_i(TAG_IDX_W'(link_raddr)),
      .rdata_o(link_rdata)
  );

  tn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(RECORD_W)
  ) u_record (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (append_valid_i),
      .waddr_i(TAG_IDX_W'(append_tag_i)),
      .wdata_i(append_record_i),
      .re_i   (pick_take_i),
      .raddr_i(TAG_IDX_W'(pick_tag_q)),
      .rdata_o(record_o)
  );

  // List and drain state
  always_comb begin
    nonempty_d   = nonempty_q;
    ready_d      = ready_q;
    busy_d       = busy_q;
    seen_d       = seen_q;
    head_d       = head_q;
    tail_d       = tail_q;
    count_d      = count_q;
    pick_valid_d = pick_valid_q;
    pick_cq_d    = pick_cq_q;
    pick_tag_d   = pick_tag_q;
    update_d     = 1'b0;
    update_cq_d  = update_cq_q;

    // Head update from the link read of the last cycle
    if (update_q) begin
      head_d[update_cq_q[CQ_IDX_W-1:0]] = link_rdata;
      busy_d[update_cq_q[CQ_IDX_W-1:0]] = 1'b0;
    end

    // Unlink the head after its post succeeded
    if (unlink_valid_i) begin
      count_d = count_d - 1'b1;
      if (last_entry) begin
        nonempty_d[unlink_cq_i[CQ_IDX_W-1:0]] = 1'b0;
        busy_d[unlink_cq_i[CQ_IDX_W-1:0]] = 1'b0;
      end else begin
        update_d = 1'b1;
        update_cq_d = unlink_cq_i;
      end
    end

    // Append at the tail
    if (append_valid_i) begin
      count_d = count_d + 1'b1;
      if (!nonempty_q[append_cq_i[CQ_IDX_W-1:0]]) begin
        head_d[append_cq_i[CQ_IDX_W-1:0]] = append_tag_i;
      end
      tail_d[append_cq_i[CQ_IDX_W-1:0]] = append_tag_i;
      nonempty_d[append_cq_i[CQ_IDX_W-1:0]] = 1'b1;
    end

    // A drain that found the CQ full stops the CQ unless a drain event came
    // in while it was in flight. That event may have been raised by a head
    // doorbell taken after the failed post, and dropping it would leave the
    // list waiting for a doorbell that never comes.
    if (fail_valid_i) begin
      busy_d[fail_cq_i[CQ_IDX_W-1:0]] = 1'b0;
      if (!seen_q[fail_cq_i[CQ_IDX_W-1:0]]) begin
        ready_d[fail_cq_i[CQ_IDX_W-1:0]] = 1'b0;
      end
    end

    // Pick register
    if (pick_take_i) begin
      pick_valid_d = 1'b0;
    end
    if (pick_load) begin
      pick_valid_d = 1'b1;
      pick_cq_d = qid_t'(picker_index);
      pick_tag_d = head_q[picker_index];
      busy_d[picker_index] = 1'b1;
      seen_d[picker_index] = 1'b0;
    end

    // Drain event last, so that it wins over a clear in the same cycle
    if (drain_valid_i) begin
      ready_d[drain_qid_i[CQ_IDX_W-1:0]] = 1'b1;
      seen_d[drain_qid_i[CQ_IDX_W-1:0]]  = 1'b1;
    end

    // With completions disabled nothing new is drained, and attempts still
    // in flight are dropped by the resolve stage.
    if (!cpl_en_i) begin
      pick_valid_d = 1'b0;
      busy_d = '0;
    end

    if (clr_i) begin
      nonempty_d   = '0;
      ready_d      = '0;
      busy_d       = '0;
      seen_d       = '0;
      count_d      = '0;
      pick_valid_d = 1'b0;
      update_d     = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q   <= '0;
      ready_q      <= '0;
      busy_q       <= '0;
      seen_q       <= '0;
      count_q      <= '0;
      pick_valid_q <= 1'b0;
      update_q     <= 1'b0;
    end else begin
      nonempty_q   <= nonempty_d;
      ready_q      <= ready_d;
      busy_q       <= busy_d;
      seen_q       <= seen_d;
      count_q      <= count_d;
      pick_valid_q <= pick_valid_d;
      update_q     <= update_d;
    end
  end

  // List pointers and the pick payload are qualified by nonempty and valid
  always_ff @(posedge clk_i) begin
    head_q      <= head_d;
    tail_q      <= tail_d;
    pick_cq_q   <= pick_cq_d;
    pick_tag_q  <= pick_tag_d;
    update_cq_q <= update_cq_d;
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_tag_o = pick_tag_q;
  assign nonempty_o = nonempty_q;
  assign count_o = count_q;
  assign busy_o = pick_valid_q || update_q || (|eligible);
  assign idle_o = !pick_valid_q && !update_q;

  // Checks
  `TN_ASSERT(ParkOneListOpPerCycle, !(append_valid_i && unlink_valid_i), clk_i, rst_ni)
  `TN_ASSERT_IMPL(
      ParkUnlinkIsHead, unlink_valid_i,
      nonempty_q[unlink_cq_i[CQ_IDX_W-1:0]] && (head_q[unlink_cq_i[CQ_IDX_W-1:0]] == unlink_tag_i),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(ParkUnlinkWhileBusy, unlink_valid_i, busy_q[unlink_cq_i[CQ_IDX_W-1:0]], clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(ParkFailWhileBusy, fail_valid_i, busy_q[fail_cq_i[CQ_IDX_W-1:0]], clk_i, rst_ni)
  `TN_ASSERT(
      ParkCqInRange,
      !(append_valid_i || unlink_valid_i || fail_valid_i) || (({1'b0, append_cq_i} < (QID_W + 1)'(NUM_Q)) && ({1'b0, unlink_cq_i} < (QID_W + 1)'(NUM_Q)) && ({1'b0, fail_cq_i} < (QID_W + 1)'(NUM_Q))),
      clk_i, rst_ni)
  `TN_ASSERT_IMPL(ParkNoHeadUpdateRace, update_q && unlink_valid_i, update_cq_q != unlink_cq_i,
                  clk_i, rst_ni)
  `TN_ASSERT_IMPL(ParkLinkNoSameWord, link_we && link_re, link_waddr != link_raddr, clk_i, rst_ni)
  `TN_ASSERT(ParkCountInRange, count_q <= (TAG_W + 1)'(NUM_TAGS), clk_i, rst_ni)
  `TN_ASSERT_IMPL(ParkCountNotEmpty, |nonempty_q, count_q != '0, clk_i, rst_ni)
  `TN_ASSERT_IMPL(
      ParkPickIsHead, pick_valid_q,
      nonempty_q[pick_cq_q[CQ_IDX_W-1:0]] && busy_q[pick_cq_q[CQ_IDX_W-1:0]] && (head_q[pick_cq_q[CQ_IDX_W-1:0]] == pick_tag_q),
      clk_i, rst_ni)
  `TN_ASSERT(ParkDrainQidInRange, !drain_valid_i || ({1'b0, drain_qid_i} < (QID_W + 1)'(NUM_Q)),
             clk_i, rst_ni)
  `TN_ASSERT_KNOWN(ParkCountKnown, count_o, clk_i, rst_ni)

endmodule
