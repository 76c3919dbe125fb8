// Proof harness for tn_irq: free CQE events, a free host and firmware on
// the register bus, and a free host interface
module tn_irq_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,

    input logic      msix_en_i,
    input logic      msix_fmask_i,
    input coal_cfg_t coal_cfg_i,

    input logic irq_valid_i,
    input vec_t irq_i,

    input logic hwr_ready_i,
    input logic hwrb_ready_i,

    input logic    rb_valid_i,
    input rb_req_t rb_req_i
);

  // Outputs of the unit
  logic busy, idle, irq_ready;
  logic hwr_valid, hwrb_valid;
  hwr_req_t hwr;
  hwr_beat_t hwrb;
  logic rb_ready, rb_rsp_valid;
  rb_rsp_t rb_rsp;

  tn_fv_const #($bits(coal_cfg_t)) u_const_coal (
      .clk_i  (clk_i),
      .value_i(coal_cfg_i)
  );

  tn_irq u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (1'b0),
      .flr_clr_i     (1'b0),
      .stop_i        (stop_i),
      .ret_i         (1'b0),
      .busy_o        (busy),
      .idle_o        (idle),
      .msix_en_i     (msix_en_i),
      .msix_fmask_i  (msix_fmask_i),
      .coal_cfg_i    (coal_cfg_i),
      .irq_valid_i   (irq_valid_i),
      .irq_ready_o   (irq_ready),
      .irq_i         (irq_i),
      .hwr_valid_o   (hwr_valid),
      .hwr_ready_i   (hwr_ready_i),
      .hwr_o         (hwr),
      .hwrb_valid_o  (hwrb_valid),
      .hwrb_ready_i  (hwrb_ready_i),
      .hwrb_o        (hwrb),
      .rb_valid_i    (rb_valid_i),
      .rb_ready_o    (rb_ready),
      .rb_req_i      (rb_req_i),
      .rb_rsp_valid_o(rb_rsp_valid),
      .rb_rsp_o      (rb_rsp)
  );

  tn_msg_after_cqe_chk u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .irq_valid_i(irq_valid_i),
      .irq_ready_i(irq_ready),
      .hwr_valid_i(hwr_valid),
      .hwr_ready_i(hwr_ready_i)
  );

  // Induction strengthening: every message that tn_irq holds or will send,
  // in the message stage and FIFO, as a pending bit or as an open coalescing
  // timer, was earned by a CQE event of its own
  localparam int unsigned HELD_W = 4;

  logic [HELD_W-1:0] held;
  logic expire_open;

  always_comb begin
    held = HELD_W'(u_irq.s1_valid_q) + HELD_W'(u_irq.msg_count);
    for (int unsigned v = 0; v < NUM_VEC; v++) begin
      held = held + HELD_W'(u_irq.pba_q[v]) + HELD_W'(u_irq.u_coal.count_q[v] != '0);
    end
  end

  assign expire_open = !u_irq.u_coal.expire_q || u_irq.u_coal.count_q[u_irq.u_coal.expire_vec_q] != '0;

  // A message goes to tn_hif only while its vector, the function and MSI-X
  // let it signal, as tn_irq sees them in that cycle
  logic hand_off_ok;

  assign hand_off_ok = !(hwr_valid && hwr_ready_i)
      || (!u_irq.mask_q[u_irq.msg_head.vec] && u_irq.en_q && !u_irq.fmask_q);

  // Induction strengthening: a queued message not yet marked held has its
  // vector unmasked
  logic queue_held_ok;
  logic s1_held_ok;

  always_comb begin
    queue_held_ok = 1'b1;
    for (int unsigned k = 0; k < 4; k++) begin
      if (k < 32'(u_irq.msg_count)) begin
        if (!u_irq.msg_held_q[u_irq.msg_rptr_q+2'(k)]
            && u_irq.mask_q[u_irq.msg_q[u_irq.msg_rptr_q+2'(k)].vec]) begin
          queue_held_ok = 1'b0;
        end
      end
    end
  end

  assign s1_held_ok = !u_irq.s1_valid_q || u_irq.s1_held_q || !u_irq.mask_q[u_irq.s1_vec_q];

  // Nothing goes to tn_hif in a cycle of a reset
  logic stop_ok;

  assign stop_ok = !stop_i || !hwr_valid;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CreditCoversHeld : assert (u_chk.credit_q >= 12'(held));
      ExpireOnOpenTimer : assert (expire_open);
      MsgFifoInRange : assert (32'(u_irq.msg_count) <= 4);
      HandOffUnmasked : assert (hand_off_ok);
      NoHandOffWhileStopped : assert (stop_ok);
      QueuePointersAgree : assert (u_irq.msg_wptr_q == u_irq.msg_rptr_q + 2'(u_irq.msg_count));
      QueueHeldCoversMask : assert (queue_held_ok);
      StageHeldCoversMask : assert (s1_held_ok);
      CoverMessageDropped : cover (u_irq.msg_drop);
      CoverDroppedByStop : cover (u_irq.msg_drop && stop_i && !u_irq.head_masked);
    end
  end

  tn_fv_hold #($bits(vec_t)) u_hold_irq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(irq_valid_i),
      .ready_i(irq_ready),
      .data_i (irq_i)
  );
  tn_fv_hold #($bits(rb_req_t)) u_hold_rb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rb_valid_i),
      .ready_i(rb_ready),
      .data_i (rb_req_i)
  );

  // tn_hif takes beats only for a request it has already taken
  tn_fv_hwr_sink u_sink (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .hwr_valid_i (hwr_valid),
      .hwr_ready_i (hwr_ready_i),
      .hwr_i       (hwr),
      .hwrb_valid_i(hwrb_valid),
      .hwrb_ready_i(hwrb_ready_i)
  );

  // One register access at a time
  logic rb_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_open_q <= 1'b0;
    end else if (rb_valid_i && rb_ready) begin
      rb_open_q <= 1'b1;
    end else if (rb_rsp_valid) begin
      rb_open_q <= 1'b0;
    end
  end

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
      assume (!irq_valid_i || 32'(irq_i) < NUM_VEC);
      assume (!rb_valid_i || !rb_open_q);
    end
  end

endmodule
