// Tag ownership at the tn_sqf ports
//
// A tag is out from the SQE handshake that carries it until tn_cq returns it
// on tag_free. It must not be handed out again while out, it must come from
// the pool of its SQ (admin or I/O), and its completion info must have been
// written for the same SQ and CID no later than the SQE.
module tn_tag_own_chk
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic      sqe_valid_i,
    input logic      sqe_ready_i,
    // The sequence number plays no part in ownership
    /* verilator lint_off UNUSEDSIGNAL */
    input sqe_msg_t  sqe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,
    input logic      tag_free_valid_i,
    input logic      tag_free_ready_i,
    input tag_t      tag_free_i,

    output logic [NUM_TAGS-1:0] tag_out_o
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);

  logic [NUM_TAGS-1:0] out_q, out_d;
  logic [NUM_TAGS-1:0] info_q, info_d;
  qid_t [NUM_TAGS-1:0] info_sqid_q, info_sqid_d;
  cid_t [NUM_TAGS-1:0] info_cid_q, info_cid_d;

  logic sqe_fire, free_fire;
  logic sqe_tag_ok, sqe_pool_ok, sqe_info_ok, cinfo_ok;
  logic [TIDX_W-1:0] sqe_idx, cinfo_idx, free_idx;

  assign sqe_fire = sqe_valid_i && sqe_ready_i;
  assign free_fire = tag_free_valid_i && tag_free_ready_i;
  assign sqe_idx = TIDX_W'(sqe_i.tag);
  assign cinfo_idx = TIDX_W'(cinfo_i.tag);
  assign free_idx = TIDX_W'(tag_free_i);
  assign tag_out_o = out_q;

  assign sqe_tag_ok = 32'(sqe_i.tag) < NUM_TAGS && !out_q[sqe_idx];
  assign sqe_pool_ok = (sqe_i.sqid == '0) == (32'(sqe_i.tag) < ADMIN_TAGS);
  assign sqe_info_ok = (info_q[sqe_idx] && info_sqid_q[sqe_idx] == sqe_i.sqid
      && info_cid_q[sqe_idx] == sqe_i.sqe[31:16])
      || (cinfo_valid_i && cinfo_i.tag == sqe_i.tag && cinfo_i.info.sqid == sqe_i.sqid
      && cinfo_i.info.cid == sqe_i.sqe[31:16]);
  assign cinfo_ok = 32'(cinfo_i.tag) < NUM_TAGS && !out_q[cinfo_idx];

  always_comb begin
    out_d = out_q;
    info_d = info_q;
    info_sqid_d = info_sqid_q;
    info_cid_d = info_cid_q;
    if (cinfo_valid_i) begin
      info_d[cinfo_idx] = 1'b1;
      info_sqid_d[cinfo_idx] = cinfo_i.info.sqid;
      info_cid_d[cinfo_idx] = cinfo_i.info.cid;
    end
    if (free_fire) begin
      out_d[free_idx] = 1'b0;
    end
    if (sqe_fire) begin
      out_d[sqe_idx]  = 1'b1;
      info_d[sqe_idx] = 1'b0;
    end
    if (clr_i) begin
      out_d  = '0;
      info_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      info_q <= '0;
    end else begin
      out_q  <= out_d;
      info_q <= info_d;
    end
  end

  always_ff @(posedge clk_i) begin
    info_sqid_q <= info_sqid_d;
    info_cid_q  <= info_cid_d;
  end

  // Tags returned at least once
  logic [NUM_TAGS-1:0] reused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reused_q <= '0;
    end else if (free_fire) begin
      reused_q[free_idx] <= 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SqeTagNotOut : assert (!sqe_fire || sqe_tag_ok);
      SqeTagPool : assert (!sqe_fire || sqe_pool_ok);
      SqeInfoFirst : assert (!sqe_fire || sqe_info_ok);
      CinfoTagNotOut : assert (!cinfo_valid_i || cinfo_ok);
      CoverAdminAndIo : cover (sqe_fire && sqe_i.sqid != '0 && out_q[ADMIN_TAGS-1:0] != '0);
    end
  end
`else
  SqeTagNotOut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sqe_fire |-> sqe_tag_ok);
  SqeTagPool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sqe_fire |-> sqe_pool_ok);
  SqeInfoFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sqe_fire |-> sqe_info_ok);
  CinfoTagNotOut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cinfo_valid_i |-> cinfo_ok);

  CoverTagReused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sqe_fire && reused_q[sqe_idx]);
`endif

endmodule
