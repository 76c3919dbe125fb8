// Proof harness for tn_cmd_mbox alone, with the clear free at any cycle
module tn_mbox_fv
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic flr_clr_i,

    input logic    rb_valid_i,
    input rb_req_t rb_req_i,

    input logic       mb_valid_i,
    input tag_t       mb_tag_i,
    input sqe_t       ctx_rdata_i,
    input logic       xr_ready_i,
    input logic       xd_a_valid_i,
    input xfer_done_t xd_a_i,
    input logic       xd_b_valid_i,
    input xfer_done_t xd_b_i,
    input logic       cpl_ready_i
);

  // Outputs of the unit
  logic rb_ready;
  logic rb_rsp_valid;
  rb_rsp_t rb_rsp;
  ns_ent_t [NUM_NS-1:0] ns;
  logic mb_ready, evt_admin_cmd;
  logic sqe_rd_req;
  tag_t sqe_rd_tag;
  logic xr_valid;
  xfer_req_t xr;
  logic xd_a_ready, xd_b_ready, evt_xfer_done, evt_refused;
  logic cpl_valid;
  cpl_src_t cpl;
  logic [TAG_W:0] held_count;
  logic busy;

  // Window grant as tn_cmd gives it, one cycle after the read starts
  logic sqe_rd_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sqe_rd_started_q <= 1'b0;
    end else if (clr_i) begin
      sqe_rd_started_q <= 1'b0;
    end else begin
      sqe_rd_started_q <= sqe_rd_req && !sqe_rd_started_q;
    end
  end

  tn_cmd_mbox u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .flr_clr_i      (flr_clr_i),
      .rb_valid_i     (rb_valid_i),
      .rb_ready_o     (rb_ready),
      .rb_req_i       (rb_req_i),
      .rb_rsp_valid_o (rb_rsp_valid),
      .rb_rsp_o       (rb_rsp),
      .ns_o           (ns),
      .mb_valid_i     (mb_valid_i),
      .mb_ready_o     (mb_ready),
      .mb_tag_i       (mb_tag_i),
      .evt_admin_cmd_o(evt_admin_cmd),
      .sqe_rd_req_o   (sqe_rd_req),
      .sqe_rd_tag_o   (sqe_rd_tag),
      .sqe_rd_gnt_i   (sqe_rd_started_q),
      .ctx_rdata_i    (ctx_rdata_i),
      .xr_valid_o     (xr_valid),
      .xr_ready_i     (xr_ready_i),
      .xr_o           (xr),
      .xd_a_valid_i   (xd_a_valid_i),
      .xd_a_ready_o   (xd_a_ready),
      .xd_a_i         (xd_a_i),
      .xd_b_valid_i   (xd_b_valid_i),
      .xd_b_ready_o   (xd_b_ready),
      .xd_b_i         (xd_b_i),
      .evt_xfer_done_o(evt_xfer_done),
      .evt_refused_o  (evt_refused),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_o          (cpl),
      .held_count_o   (held_count),
      .busy_o         (busy)
  );

  // Environment
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  tn_fv_hold #(
      .WIDTH($bits(rb_req_t))
  ) u_rb_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rb_valid_i),
      .ready_i(rb_ready),
      .data_i (rb_req_i)
  );

  tn_fv_hold #(
      .WIDTH(TAG_W)
  ) u_mb_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mb_valid_i),
      .ready_i(mb_ready),
      .data_i (mb_tag_i)
  );

  tn_fv_const #(
      .WIDTH(SQE_W)
  ) u_sqe_const (
      .clk_i  (clk_i),
      .value_i(ctx_rdata_i)
  );

  // Checks
  tn_mbox_answer_chk u_answer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .rb_valid_i    (rb_valid_i),
      .rb_ready_i    (rb_ready),
      .rb_req_i      (rb_req_i),
      .rb_rsp_valid_i(rb_rsp_valid),
      .rb_rsp_i      (rb_rsp),
      .sqe_i         (ctx_rdata_i)
  );

  // Invariants for the induction, read by hierarchical name
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      BusyWhileOpen : assert (u_dut.busy_q == u_answer.open_q);
      AnswerWhileOpen : assert (!u_dut.rsp_valid_q || u_answer.open_q);
      WindowWhileOpen :
      assert (!(u_dut.sqe_req_q || u_dut.sqe_data_q)
          || (u_answer.open_q && u_answer.window_q && !u_answer.write_q && !u_dut.rsp_valid_q));
    end
  end
`endif

endmodule
