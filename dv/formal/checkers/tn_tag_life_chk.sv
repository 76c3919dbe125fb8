// Tag life on the sqe, cinfo, cpl and tag_free channels
//
// A tag is free until tn_sqf hands it to tn_cmd with an SQE, out until tn_cmd
// sends its one completion request, and done until tn_cq gives it back. Each
// rule belongs to the unit that drives its channel. A proof harness asserts
// the rules of its own unit and assumes the others, so every assumption of
// one harness is an assertion of another. Simulation asserts them all.
module tn_tag_life_chk
  import tn_pkg::*;
#(
    parameter bit SQF_OWN = 1'b1,
    parameter bit CMD_OWN = 1'b1,
    parameter bit CQ_OWN  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Only the tag, SQID and CID of each message are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      sqe_valid_i,
    input logic      sqe_ready_i,
    input sqe_msg_t  sqe_i,
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,
    input logic      cpl_valid_i,
    input logic      cpl_ready_i,
    input cpl_req_t  cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      tag_free_valid_i,
    input logic      tag_free_ready_i,
    input tag_t      tag_free_i
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);

  typedef enum logic [1:0] {
    TAG_FREE = 2'd0,
    TAG_OUT  = 2'd1,
    TAG_DONE = 2'd2
  } life_e;

  life_e [NUM_TAGS-1:0] state_q, state_d;
  logic [NUM_TAGS-1:0] info_q, info_d;
  qid_t [NUM_TAGS-1:0] sqid_q, sqid_d;
  cid_t [NUM_TAGS-1:0] cid_q, cid_d;

  logic sqe_fire, cpl_fire, free_fire;
  logic [TIDX_W-1:0] sqe_idx, cinfo_idx, cpl_idx, free_idx;

  assign sqe_fire = sqe_valid_i && sqe_ready_i;
  assign cpl_fire = cpl_valid_i && cpl_ready_i;
  assign free_fire = tag_free_valid_i && tag_free_ready_i;
  assign sqe_idx = TIDX_W'(sqe_i.tag);
  assign cinfo_idx = TIDX_W'(cinfo_i.tag);
  assign cpl_idx = TIDX_W'(cpl_i.tag);
  assign free_idx = TIDX_W'(tag_free_i);

  // Rules, one per channel
  logic sqe_ok, cinfo_ok, cpl_ok, free_ok;
  logic sqe_info_kept, sqe_info_now;

  assign sqe_info_kept = info_q[sqe_idx] && sqid_q[sqe_idx] == sqe_i.sqid
      && cid_q[sqe_idx] == sqe_i.sqe[31:16];
  assign sqe_info_now = cinfo_valid_i && cinfo_i.tag == sqe_i.tag
      && cinfo_i.info.sqid == sqe_i.sqid && cinfo_i.info.cid == sqe_i.sqe[31:16];
  assign sqe_ok = 32'(sqe_i.tag) < NUM_TAGS && state_q[sqe_idx] == TAG_FREE
      && (sqe_i.sqid == '0) == (32'(sqe_i.tag) < ADMIN_TAGS) && (sqe_info_kept || sqe_info_now);
  assign cinfo_ok = 32'(cinfo_i.tag) < NUM_TAGS && state_q[cinfo_idx] == TAG_FREE
      && !info_q[cinfo_idx];
  assign cpl_ok = 32'(cpl_i.tag) < NUM_TAGS && state_q[cpl_idx] == TAG_OUT;
  assign free_ok = 32'(tag_free_i) < NUM_TAGS && state_q[free_idx] == TAG_DONE;

  // Model update
  always_comb begin
    state_d = state_q;
    info_d = info_q;
    sqid_d = sqid_q;
    cid_d = cid_q;

    if (cinfo_valid_i) begin
      info_d[cinfo_idx] = 1'b1;
      sqid_d[cinfo_idx] = cinfo_i.info.sqid;
      cid_d[cinfo_idx]  = cinfo_i.info.cid;
    end
    if (free_fire) begin
      state_d[free_idx] = TAG_FREE;
    end
    if (cpl_fire) begin
      state_d[cpl_idx] = TAG_DONE;
    end
    if (sqe_fire) begin
      state_d[sqe_idx] = TAG_OUT;
      info_d[sqe_idx]  = 1'b0;
    end

    if (clr_i) begin
      state_d = {NUM_TAGS{TAG_FREE}};
      info_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NUM_TAGS{TAG_FREE}};
      info_q  <= '0;
    end else begin
      state_q <= state_d;
      info_q  <= info_d;
    end
  end

  always_ff @(posedge clk_i) begin
    sqid_q <= sqid_d;
    cid_q  <= cid_d;
  end

  // Checked in every cycle but the clear, which ends every tag's life
  logic live;

  assign live = rst_ni && !clr_i;

  // Tags returned at least once
  logic [NUM_TAGS-1:0] reused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reused_q <= '0;
    end else if (free_fire) begin
      reused_q[free_idx] <= 1'b1;
    end
  end

  logic admin_out;

  always_comb begin
    admin_out = 1'b0;
    for (int unsigned t = 0; t < ADMIN_TAGS; t++) begin
      admin_out |= state_q[t] == TAG_OUT;
    end
  end

`ifdef FORMAL
  if (SQF_OWN) begin : g_sqf_assert
    always_ff @(posedge clk_i) begin
      if (live) begin
        SqeTagFree : assert (!sqe_fire || sqe_ok);
        CinfoTagFree : assert (!cinfo_valid_i || cinfo_ok);
        CoverAdminAndIo : cover (sqe_fire && sqe_i.sqid != '0 && admin_out);
      end
    end
  end else begin : g_sqf_assume
    always_comb begin
      if (live) begin
        assume (!sqe_fire || sqe_ok);
        assume (!cinfo_valid_i || cinfo_ok);
      end
    end
  end

  if (CMD_OWN) begin : g_cmd_assert
    always_ff @(posedge clk_i) begin
      if (live) begin
        CplTagOut : assert (!cpl_fire || cpl_ok);
        CoverCpl : cover (cpl_fire && cpl_ok);
      end
    end
  end else begin : g_cmd_assume
    always_comb begin
      if (live) begin
        assume (!cpl_fire || cpl_ok);
      end
    end
  end

  if (CQ_OWN) begin : g_cq_assert
    always_ff @(posedge clk_i) begin
      if (live) begin
        TagFreeDone : assert (!free_fire || free_ok);
        CoverTagFree : cover (free_fire && free_ok);
      end
    end
  end else begin : g_cq_assume
    always_comb begin
      if (live) begin
        assume (!free_fire || free_ok);
      end
    end
  end
`else
  SqeTagFree :
  assert property (@(posedge clk_i) disable iff (!live) sqe_fire |-> sqe_ok);
  CinfoTagFree :
  assert property (@(posedge clk_i) disable iff (!live) cinfo_valid_i |-> cinfo_ok);
  CplTagOut :
  assert property (@(posedge clk_i) disable iff (!live) cpl_fire |-> cpl_ok);
  TagFreeDone :
  assert property (@(posedge clk_i) disable iff (!live) free_fire |-> free_ok);

  CoverAdminAndIo :
  cover property (@(posedge clk_i) disable iff (!live) sqe_fire && sqe_i.sqid != '0 && admin_out);
  CoverTagReused :
  cover property (@(posedge clk_i) disable iff (!live) sqe_fire && reused_q[sqe_idx]);
`endif

endmodule
