// Per-vector interrupt coalescing
//
// Each vector counts the CQEs it has aggregated, and a nonzero count means
// its timer is open. Opening a timer records the current value of a global
// tick counter, and a scanner visits one vector a cycle to find timers that
// have run for COAL.TIME ticks. The decision for a new CQE is made in the
// cycle it is taken, so back-to-back CQEs on one vector need no forwarding.
module tn_irq_coal
  import tn_pkg::*;
  import tn_irq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input coal_cfg_t               coal_cfg_i,
    input logic      [NUM_VEC-1:0] vec_cd_i,

    // CQE taken this cycle, and whether it fires at once
    input  logic  cqe_take_i,
    input  vidx_t cqe_vec_i,
    output logic  cqe_fire_o,

    // Timer that has run out, offered until taken
    output logic  expire_valid_o,
    input  logic  expire_take_i,
    output vidx_t expire_vec_o,

    output logic timer_open_o
);

  `include "tn_assert.svh"

  // Nine bits let a timer wait 256 ticks past its due tick for the scanner
  // before the elapsed count wraps, while TIME itself is at most 255.
  localparam int unsigned TICK_W = 9;

  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [$bits(coal_cfg_i.thr)-1:0] count_t;
  typedef logic [$bits(coal_cfg_i.tick_cycles)-1:0] prescale_t;

  count_t               count_q[NUM_VEC];
  count_t               count_d[NUM_VEC];
  tick_t                stamp_q[NUM_VEC];
  logic   [NUM_VEC-1:0] open;

  always_comb begin
    for (int v = 0; v < int'(NUM_VEC); v++) begin
      open[v] = (count_q[v] != '0);
    end
  end

  assign timer_open_o = (open != '0);

  // ------------------------------------------------------------------
  // Tick counter
  // ------------------------------------------------------------------
  prescale_t prescale_q, prescale_d;
  tick_t tick_q, tick_d;
  logic tick_end;

  assign tick_end = ((prescale_q + 1'b1) >= coal_cfg_i.tick_cycles);

  always_comb begin
    prescale_d = prescale_q;
    tick_d = tick_q;
    if (timer_open_o) begin
      prescale_d = prescale_q + 1'b1;
      if (tick_end) begin
        prescale_d = '0;
        tick_d = tick_q + 1'b1;
      end
    end
    if (clr_i) begin
      prescale_d = '0;
      tick_d = '0;
    end
  end

  // ------------------------------------------------------------------
  // Decision for a new CQE
  // ------------------------------------------------------------------
  // TIME = 0 asks for no delay, so it fires at once whatever THR says.
  assign cqe_fire_o = (cqe_vec_i == '0) || vec_cd_i[cqe_vec_i] || (coal_cfg_i.time_ticks == '0)
      || (count_q[cqe_vec_i] >= coal_cfg_i.thr);

  // ------------------------------------------------------------------
  // Scanner
  // ------------------------------------------------------------------
  vidx_t scan_q, scan_d;
  logic expire_q, expire_d;
  vidx_t expire_vec_q, expire_vec_d;
  tick_t elapsed;
  logic  scan_expired;
  logic  fire_at_scan;

  assign elapsed = tick_q - stamp_q[scan_q];
  assign scan_expired = open[scan_q] && (elapsed >= tick_t'(coal_cfg_i.time_ticks));
  assign fire_at_scan = cqe_take_i && cqe_fire_o && (cqe_vec_i == scan_q);

  // The expiry is offered from a register so that the CQE ready does not
  // wait for the scan compare. A CQE that fires the scanned vector in the
  // same cycle closes its timer, so no offer is made.
  assign expire_valid_o = expire_q;
  assign expire_vec_o = expire_vec_q;

  always_comb begin
    scan_d = scan_q;
    expire_d = expire_q;
    expire_vec_d = expire_vec_q;
    if (expire_q) begin
      if (expire_take_i) begin
        expire_d = 1'b0;
      end
    end else begin
      if (scan_expired && !fire_at_scan) begin
        expire_d = 1'b1;
        expire_vec_d = scan_q;
      end
      scan_d = (scan_q == vidx_t'(NUM_VEC - 1)) ? '0 : scan_q + 1'b1;
    end
    if (clr_i) begin
      scan_d   = '0;
      expire_d = 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Counts
  // ------------------------------------------------------------------
  always_comb begin
    for (int v = 0; v < int'(NUM_VEC); v++) begin
      count_d[v] = count_q[v];
      if (cqe_take_i && (cqe_vec_i == vidx_t'(v))) begin
        count_d[v] = cqe_fire_o ? '0 : count_q[v] + 1'b1;
      end
      if (expire_take_i && (expire_vec_q == vidx_t'(v))) begin
        count_d[v] = '0;
      end
      if (clr_i) begin
        count_d[v] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      tick_q <= '0;
      scan_q <= '0;
      expire_q <= 1'b0;
      expire_vec_q <= '0;
      for (int v = 0; v < int'(NUM_VEC); v++) begin
        count_q[v] <= '0;
      end
    end else begin
      prescale_q <= prescale_d;
      tick_q <= tick_d;
      scan_q <= scan_d;
      expire_q <= expire_d;
      expire_vec_q <= expire_vec_d;
      for (int v = 0; v < int'(NUM_VEC); v++) begin
        count_q[v] <= count_d[v];
      end
    end
  end

  // The stamp is read only while the count is nonzero
  always_ff @(posedge clk_i) begin
    if (cqe_take_i && !cqe_fire_o && !open[cqe_vec_i]) begin
      stamp_q[cqe_vec_i] <= tick_q;
    end
  end

  // Checks
  `TN_ASSERT_IMPL(CqeVecInRange, cqe_take_i, int'(cqe_vec_i) < int'(NUM_VEC), clk_i, rst_ni)
  `TN_ASSERT(ScanInRange, int'(scan_q) < int'(NUM_VEC), clk_i, rst_ni)
  `TN_ASSERT(OneEventPerCycle, !(cqe_take_i && expire_take_i), clk_i, rst_ni)
  `TN_ASSERT_IMPL(TakeOnlyOffered, expire_take_i, expire_valid_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(OfferOnlyOpen, expire_q, open[expire_vec_q], clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoCqeWhileOffered, expire_q, !cqe_take_i, clk_i, rst_ni)
  `TN_ASSERT(AdminNeverOpen, !open[0], clk_i, rst_ni)

  `TN_COVER(TimerExpires, expire_take_i, clk_i, rst_ni)
  `TN_COVER(ThresholdFires, cqe_take_i && cqe_fire_o && open[cqe_vec_i], clk_i, rst_ni)

endmodule
