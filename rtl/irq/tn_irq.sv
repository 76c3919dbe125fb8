// MSI-X table, pending bits and message issue
//
// A CQE event, a coalescing timer that ran out, or a held message whose
// vector became deliverable picks one vector a cycle. A vector that may not
// signal sets its PBA bit, and otherwise its table entry is read and the
// message waits in a short queue for tn_hif. Each queued message watches the
// mask events of its own vector, and one that was masked while it waited is
// dropped at the head and leaves its PBA bit set instead. Host and firmware
// registers share the table RAM read port with the message path, and a
// register read wins that cycle.
module tn_irq
  import tn_pkg::*;
  import tn_irq_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic flr_clr_i,
    input  logic stop_i,
    input  logic ret_i,
    output logic busy_o,
    output logic idle_o,

    // PCIe side band and settings
    input logic      msix_en_i,
    input logic      msix_fmask_i,
    input coal_cfg_t coal_cfg_i,

    // CQE issued on a vector
    input  logic irq_valid_i,
    output logic irq_ready_o,
    input  vec_t irq_i,

    // Host write client
    output logic      hwr_valid_o,
    input  logic      hwr_ready_i,
    output hwr_req_t  hwr_o,
    output logic      hwrb_valid_o,
    input  logic      hwrb_ready_i,
    output hwr_beat_t hwrb_o,

    // Register bus
    input  logic    rb_valid_i,
    output logic    rb_ready_o,
    // Every register is written whole, so the strobes are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_req_t rb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    rb_rsp_valid_o,
    output rb_rsp_t rb_rsp_o
);

  `include "tn_assert.svh"

  localparam int unsigned VEC_WORDS = (NUM_VEC + 31) / 32;
  localparam int unsigned MSG_DEPTH = 4;
  localparam int unsigned MSG_PTR_W = $clog2(MSG_DEPTH);
  localparam int unsigned MSG_CNT_W = $clog2(MSG_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(STRB_W / 4);

  // Table words within a 16-byte entry
  localparam logic [1:0] WORD_ADDR_LO = 2'd0;
  localparam logic [1:0] WORD_ADDR_HI = 2'd1;
  localparam logic [1:0] WORD_DATA = 2'd2;
  localparam logic [1:0] WORD_CTRL = 2'd3;

  typedef struct packed {
    vidx_t       vec;
    logic        release_msg;
    logic [31:0] addr_hi;
    logic [29:0] addr_lo;
    logic [31:0] data;
  } msg_t;

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic [31:0]       data;
  } beat_t;

  typedef enum logic [2:0] {
    RB_NONE,
    RB_TABLE,
    RB_CTRL,
    RB_PBA,
    RB_VEC_CD
  } rb_target_e;

  // ------------------------------------------------------------------
  // Vector state in flops
  // ------------------------------------------------------------------
  logic [NUM_VEC-1:0] mask_q, mask_d;
  logic [NUM_VEC-1:0] pba_q, pba_d;
  logic [NUM_VEC-1:0] vec_cd_q, vec_cd_d;
  logic en_q, fmask_q;
  logic deliver_ok;
  logic [NUM_VEC-1:0] deliverable;
  logic release_any;
  vidx_t release_vec;

  // Lowest set bit, picked within groups of 16 and then among groups
  localparam int unsigned PICK_GROUPS = (NUM_VEC + 15) / 16;

  function automatic vidx_t first_set(logic [NUM_VEC-1:0] bits);
    logic [PICK_GROUPS*16-1:0] padded;
    logic [3:0] low[PICK_GROUPS];
    logic [PICK_GROUPS-1:0] any;
    vidx_t index;
    padded = (PICK_GROUPS * 16)'(bits);
    for (int g = 0; g < int'(PICK_GROUPS); g++) begin
      low[g] = '0;
      any[g] = (padded[g*16+:16] != '0);
      for (int i = 15; i >= 0; i--) begin
        if (padded[g*16+i]) begin
          low[g] = 4'(unsigned'(i));
        end
      end
    end
    index = '0;
    for (int g = int'(PICK_GROUPS) - 1; g >= 0; g--) begin
      if (any[g]) begin
        index = vidx_t'(g * 16 + int'(low[g]));
      end
    end
    return index;
  endfunction

  assign deliver_ok  = en_q && !fmask_q;
  assign deliverable = pba_q & ~mask_q & {NUM_VEC{deliver_ok}};
  assign release_any = (deliverable != '0);
  assign release_vec = first_set(deliverable);

  // ------------------------------------------------------------------
  // Register bus decode
  // ------------------------------------------------------------------
  logic rb_take;
  rb_target_e rb_target;
  vidx_t rb_vec;
  logic [1:0] rb_word;
  logic [6:0] rb_index;
  logic rb_table_read;
  logic rb_hold_q;
  logic rb_rsp_valid_q;
  logic rsp_table_read_q;
  rb_target_e rsp_target_q;
  vidx_t rsp_vec_q;
  logic [1:0] rsp_word_q;
  logic [31:0] rsp_flop_data_q;
  logic [31:0] flop_rdata;
  logic rb_err;
  logic rsp_err_q;
  logic [VEC_WORDS*32-1:0] pba_words;
  logic [VEC_WORDS*32-1:0] vec_cd_words;

  // A request is held one cycle and answered the next. The table read
  // happens in the hold cycle, so the event logic sees the port taken from
  // a flop.
  assign rb_ready_o = !rb_hold_q && !rb_rsp_valid_q;
  assign rb_take = rb_valid_i && rb_ready_o;

  assign rb_vec = rb_req_i.addr[4+:VIDX_W];
  assign rb_word = rb_req_i.addr[3:2];
  assign rb_index = rb_req_i.addr[8:2];

  // Host offsets 0x2000-0x3FFF, firmware offsets 0x0200-0x03FF
  always_comb begin
    rb_target = RB_NONE;
    rb_err = 1'b0;
    if (rb_req_i.addr[15:13] == 3'b001) begin
      if (rb_req_i.addr[12] == 1'b0) begin
        if (int'(rb_req_i.addr[11:4]) < int'(NUM_VEC)) begin
          rb_target = (rb_word == WORD_CTRL) ? RB_CTRL : RB_TABLE;
        end
      end else if (int'(rb_req_i.addr[11:2]) < int'(VEC_WORDS)) begin
        rb_target = RB_PBA;
      end
    end else if (rb_req_i.addr[15:9] == 7'b000_0001) begin
      if (int'(rb_index) < int'(VEC_WORDS)) begin
        rb_target = RB_VEC_CD;
      end else begin
        rb_err = 1'b1;
      end
    end else begin
      rb_err = 1'b1;
    end
  end

  assign rb_table_read = rb_hold_q && rsp_table_read_q;

  assign pba_words = (VEC_WORDS * 32)'(pba_q);
  assign vec_cd_words = (VEC_WORDS * 32)'(vec_cd_q);

  always_comb begin
    flop_rdata = '0;
    case (rb_target)
      RB_CTRL:   flop_rdata = {31'd0, mask_q[rb_vec]};
      RB_PBA:    flop_rdata = pba_words[rb_req_i.addr[11:2]*32+:32];
      RB_VEC_CD: flop_rdata = vec_cd_words[rb_index*32+:32];
      RB_TABLE:  flop_rdata = '0;
      RB_NONE:   flop_rdata = '0;
      default:   flop_rdata = '0;
    endcase
  end

  // ------------------------------------------------------------------
  // Event selection
  // ------------------------------------------------------------------
  logic msg_room;
  logic s0_open;
  logic take_release;
  logic take_expire;
  logic take_cqe;
  logic cqe_fire;
  logic expire_valid;
  vidx_t expire_vec;
  vidx_t cqe_vec;
  logic fire;
  vidx_t fire_vec;
  logic fire_blocked;
  logic send;
  logic s1_valid_q;
  vidx_t s1_vec_q;
  logic s1_held_q;
  logic s1_release_q;
  logic [MSG_CNT_W-1:0] msg_count;
  logic timer_open;

  // Release of held messages goes first, then timers, then new CQEs
  assign msg_room = (32'(msg_count) + 32'(s1_valid_q)) < MSG_DEPTH;
  assign s0_open = msg_room && !rb_table_read && !clr_i && !stop_i;
  assign take_release = s0_open && release_any;
  assign take_expire = s0_open && !release_any && expire_valid;

  // During a reset no message is started, and open timers wait for the
  // clear. A CQE event that tn_cq had already raised is taken and dropped,
  // because tn_cq does not go idle while it is held.
  assign irq_ready_o = stop_i || (s0_open && !release_any && !expire_valid);
  assign take_cqe = irq_valid_i && irq_ready_o && !stop_i;
  assign cqe_vec = irq_i[VIDX_W-1:0];

  tn_irq_coal u_coal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .coal_cfg_i    (coal_cfg_i),
      .vec_cd_i      (vec_cd_q),
      .cqe_take_i    (take_cqe),
      .cqe_vec_i     (cqe_vec),
      .cqe_fire_o    (cqe_fire),
      .expire_valid_o(expire_valid),
      .expire_take_i (take_expire),
      .expire_vec_o  (expire_vec),
      .timer_open_o  (timer_open)
  );

  always_comb begin
    fire_vec = cqe_vec;
    if (take_release) begin
      fire_vec = release_vec;
    end else if (take_expire) begin
      fire_vec = expire_vec;
    end
  end

  assign fire = take_release || take_expire || (take_cqe && cqe_fire);
  assign fire_blocked = mask_q[fire_vec] || !deliver_ok;
  assign send = take_release || (fire && !fire_blocked);

  // ------------------------------------------------------------------
  // MSI-X table
  // ------------------------------------------------------------------
  logic [31:0] table_addr_lo;
  logic [31:0] table_addr_hi;
  logic [31:0] table_data;
  logic table_re;
  vidx_t table_raddr;
  vidx_t table_waddr;
  logic table_write;

  assign table_re = rb_table_read || send;
  assign table_raddr = rb_table_read ? rsp_vec_q : fire_vec;
  assign table_waddr = rb_vec;
  assign table_write = rb_take && rb_req_i.write && (rb_target == RB_TABLE);

  // Message Address bits [1:0] are kept at zero
  tn_ram_1r1w #(
      .DEPTH(NUM_VEC),
      .WIDTH(32)
  ) u_addr_lo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (table_write && (rb_word == WORD_ADDR_LO)),
      .waddr_i(table_waddr),
      .wdata_i({rb_req_i.wdata[31:2], 2'b00}),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_addr_lo)
  );

  tn_ram_1r1w #(
      .DEPTH(NUM_VEC),
      .WIDTH(32)
  ) u_addr_hi (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (table_write && (rb_word == WORD_ADDR_HI)),
      .waddr_i(table_waddr),
      .wdata_i(rb_req_i.wdata),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_addr_hi)
  );

  tn_ram_1r1w #(
      .DEPTH(NUM_VEC),
      .WIDTH(32)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (table_write && (rb_word == WORD_DATA)),
      .waddr_i(table_waddr),
      .wdata_i(rb_req_i.wdata),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_data)
  );

  // ------------------------------------------------------------------
  // Message queue and host write
  // ------------------------------------------------------------------
  msg_t msg_in;
  msg_t msg_head;
  msg_t msg_q[MSG_DEPTH];
  logic [MSG_DEPTH-1:0] msg_held_q, msg_held_d;
  logic [MSG_PTR_W-1:0] msg_wptr_q, msg_wptr_d;
  logic [MSG_PTR_W-1:0] msg_rptr_q, msg_rptr_d;
  logic [MSG_CNT_W-1:0] msg_count_q, msg_count_d;
  logic msg_valid;
  logic msg_in_ready;
  logic msg_push;
  logic msg_pop;
  logic msg_send;
  logic msg_drop;
  logic head_masked;
  logic head_withheld;
  logic mask_set;
  logic s1_held_d;
  logic beat_in_ready;
  beat_t beat_in;
  beat_t beat_head;
  logic beat_valid;
  logic [1:0] beat_count;

  assign msg_in = '{
          vec: s1_vec_q,
          release_msg: s1_release_q,
          addr_hi: table_addr_hi,
          addr_lo: table_addr_lo[31:2],
          data: table_data
      };

  // Mask events, as seen by a message of one vector
  assign mask_set = rb_take && rb_req_i.write && (rb_target == RB_CTRL) && rb_req_i.wdata[0];

  function automatic logic masked_now(vidx_t vec);
    return flr_clr_i || (mask_set && (rb_vec == vec));
  endfunction

  // A message read out this cycle was deliverable, so only a mask written in
  // the same cycle can catch it before it enters the queue.
  assign s1_held_d = masked_now(fire_vec);

  assign msg_count = msg_count_q;
  assign msg_valid = (msg_count_q != '0);
  assign msg_in_ready = (msg_count_q != MSG_CNT_W'(MSG_DEPTH));
  assign msg_push = s1_valid_q && msg_in_ready;
  assign msg_head = msg_q[msg_rptr_q];

  // The held flag stays set once the vector has been masked, even if it is
  // unmasked again, because the host may have rewritten the entry meanwhile.
  always_comb begin
    msg_held_d = msg_held_q;
    for (int i = 0; i < int'(MSG_DEPTH); i++) begin
      if (msg_held_q[i] || !deliver_ok || masked_now(msg_q[i].vec)) begin
        msg_held_d[i] = 1'b1;
      end
    end
    if (msg_push) begin
      msg_held_d[msg_wptr_q] = s1_held_q || !deliver_ok || masked_now(s1_vec_q);
    end
  end

  // Head check, the last point before tn_hif takes the message. From the
  // first cycle of a reset nothing more is handed over, so stop_i drops the
  // head as a mask would.
  assign head_masked = msg_held_q[msg_rptr_q] || !deliver_ok;
  assign head_withheld = head_masked || stop_i;
  assign msg_drop = msg_valid && head_withheld;
  assign msg_pop = msg_send || msg_drop;

  always_comb begin
    msg_wptr_d  = msg_wptr_q;
    msg_rptr_d  = msg_rptr_q;
    msg_count_d = msg_count_q;
    if (msg_push) begin
      msg_wptr_d = (msg_wptr_q == MSG_PTR_W'(MSG_DEPTH - 1)) ? '0 : msg_wptr_q + 1'b1;
    end
    if (msg_pop) begin
      msg_rptr_d = (msg_rptr_q == MSG_PTR_W'(MSG_DEPTH - 1)) ? '0 : msg_rptr_q + 1'b1;
    end
    case ({
      msg_push, msg_pop
    })
      2'b10:   msg_count_d = msg_count_q + 1'b1;
      2'b01:   msg_count_d = msg_count_q - 1'b1;
      default: msg_count_d = msg_count_q;
    endcase
    if (clr_i) begin
      msg_wptr_d  = '0;
      msg_rptr_d  = '0;
      msg_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_wptr_q  <= '0;
      msg_rptr_q  <= '0;
      msg_count_q <= '0;
      msg_held_q  <= '0;
    end else begin
      msg_wptr_q  <= msg_wptr_d;
      msg_rptr_q  <= msg_rptr_d;
      msg_count_q <= msg_count_d;
      msg_held_q  <= msg_held_d;
    end
  end

  // Message storage needs no reset
  always_ff @(posedge clk_i) begin
    if (msg_push) begin
      msg_q[msg_wptr_q] <= msg_in;
    end
  end

  // The request goes out only when its beat has a place to wait. It is
  // withdrawn if its vector is masked while tn_hif holds it off.
  assign hwr_valid_o = msg_valid && !head_withheld && beat_in_ready;
  assign hwr_o = '{addr: {msg_head.addr_hi, msg_head.addr_lo, 2'b00}, len: '0};
  assign msg_send = hwr_valid_o && hwr_ready_i;

  assign beat_in = '{lane: msg_head.addr_lo[LANE_W-1:0], data: msg_head.data};

  tn_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (msg_send),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(hwrb_ready_i),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  assign hwrb_valid_o = beat_valid;
  assign hwrb_o = '{
          data: {(STRB_W / 4) {beat_head.data}},
          strb: strb_t'(4'hf) << (beat_head.lane * 4),
          last: 1'b1
      };

  // ------------------------------------------------------------------
  // State update
  // ------------------------------------------------------------------
  always_comb begin
    mask_d = mask_q;
    pba_d = pba_q;
    vec_cd_d = vec_cd_q;

    // A release of the vector being dropped covers the dropped message,
    // because it reads the table afresh, so the clear wins. A message that
    // only the reset dropped sets the bit if it was a release, because a
    // controller reset keeps the PBA, and a CQE or expiry message is lost.
    if (msg_drop && (head_masked || msg_head.release_msg)) begin
      pba_d[msg_head.vec] = 1'b1;
    end

    if (take_release) begin
      pba_d[release_vec] = 1'b0;
    end else if (fire && fire_blocked) begin
      pba_d[fire_vec] = 1'b1;
    end

    if (rb_take && rb_req_i.write) begin
      if (rb_target == RB_CTRL) begin
        mask_d[rb_vec] = rb_req_i.wdata[0];
      end
      if (rb_target == RB_VEC_CD) begin
        for (int v = 0; v < int'(NUM_VEC); v++) begin
          if ((v / 32) == int'(rb_index)) begin
            vec_cd_d[v] = rb_req_i.wdata[v%32];
          end
        end
      end
    end

    // Function level reset masks every vector and drops held messages
    if (flr_clr_i) begin
      mask_d = '1;
      pba_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
      pba_q <= '0;
      vec_cd_q <= '0;
      en_q <= 1'b0;
      fmask_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_vec_q <= '0;
      s1_held_q <= 1'b0;
      s1_release_q <= 1'b0;
      rb_hold_q <= 1'b0;
      rb_rsp_valid_q <= 1'b0;
      rsp_table_read_q <= 1'b0;
      rsp_target_q <= RB_NONE;
      rsp_vec_q <= '0;
      rsp_word_q <= '0;
      rsp_flop_data_q <= '0;
      rsp_err_q <= 1'b0;
    end else begin
      mask_q <= mask_d;
      pba_q <= pba_d;
      vec_cd_q <= vec_cd_d;
      en_q <= msix_en_i;
      fmask_q <= msix_fmask_i;
      s1_valid_q <= send && !clr_i;
      // Loaded only with a message, because the vector of an idle cycle can
      // come from storage that is unwritten after reset
      if (send) begin
        s1_vec_q <= fire_vec;
        s1_held_q <= s1_held_d;
        s1_release_q <= take_release;
      end
      rb_hold_q <= rb_take;
      rb_rsp_valid_q <= rb_hold_q;
      if (rb_take) begin
        rsp_table_read_q <= !rb_req_i.write && (rb_target == RB_TABLE);
        rsp_target_q <= rb_target;
        rsp_vec_q <= rb_vec;
        rsp_word_q <= rb_word;
        rsp_flop_data_q <= flop_rdata;
        rsp_err_q <= rb_err;
      end
    end
  end

  // ------------------------------------------------------------------
  // Register response
  // ------------------------------------------------------------------
  logic [31:0] rsp_table_data;

  always_comb begin
    case (rsp_word_q)
      WORD_ADDR_LO: rsp_table_data = table_addr_lo;
      WORD_ADDR_HI: rsp_table_data = table_addr_hi;
      default:      rsp_table_data = table_data;
    endcase
  end

  assign rb_rsp_valid_o = rb_rsp_valid_q;
  assign rb_rsp_o = '{
          rdata: (rsp_target_q == RB_TABLE) ? rsp_table_data : rsp_flop_data_q,
          err: rsp_err_q
      };

  // ------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------
  // A side-band change must be clocked in, so it counts as work
  assign busy_o = s1_valid_q || (msg_count != '0) || (beat_count != '0) || timer_open
      || release_any || rb_hold_q || rb_rsp_valid_q || (en_q != msix_en_i) || (fmask_q != msix_fmask_i);
  assign idle_o = !s1_valid_q && (msg_count == '0) && (beat_count == '0) && !timer_open
      && !release_any;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  // A controller clear empties tn_hif in the same cycle, so it may drop a message
  `TN_ASSERT_HANDSHAKE(HwrbStable, hwrb_valid_o, hwrb_ready_i, hwrb_o, clk_i, rst_ni && !clr_i)

  // No message of a masked vector, a masked function or with MSI-X off goes to tn_hif
  `TN_ASSERT_IMPL(HandOffUnmasked, msg_send, !mask_q[msg_head.vec] && en_q && !fmask_q, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(HeadUnheldUnmasked, msg_valid && !head_withheld, !mask_q[msg_head.vec], clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(DropOnlyWithheld, msg_drop, !msg_send && !hwr_valid_o, clk_i, rst_ni)
  `TN_ASSERT_IMPL(IrqVecInRange, irq_valid_i, int'(irq_i) < int'(NUM_VEC), clk_i, rst_ni)
  `TN_ASSERT_IMPL(MsgNoOverflow, s1_valid_q, msg_in_ready, clk_i, rst_ni)
  `TN_ASSERT_IMPL(SendOnlyDeliverable, send, !mask_q[fire_vec] && deliver_ok, clk_i, rst_ni)
  `TN_ASSERT_IMPL(ReleaseOnlyPending, take_release, pba_q[release_vec], clk_i, rst_ni)
  `TN_ASSERT_IMPL(FireNeverPending, fire && !take_release, !pba_q[fire_vec] || fire_blocked, clk_i,
                  rst_ni)
  `TN_ASSERT_IMPL(NoMessageWhileStopped, stop_i, !fire && !take_cqe, clk_i, rst_ni)
  `TN_ASSERT_IMPL(NoHandOffWhileStopped, stop_i, !hwr_valid_o && !msg_send, clk_i, rst_ni)
  `TN_ASSERT(OneSource, $onehot0({take_release, take_expire, take_cqe}), clk_i, rst_ni)

  `TN_COVER(MessageHeld, fire && fire_blocked, clk_i, rst_ni)
  `TN_COVER(QueuedMessageDropped, msg_drop, clk_i, rst_ni)
  `TN_COVER(DropMeetsRelease, msg_drop && take_release && (release_vec == msg_head.vec), clk_i,
            rst_ni)
  `TN_COVER(MessageReleased, take_release, clk_i, rst_ni)
  `TN_COVER(TableReadMeetsMessage, rb_table_read && (release_any || expire_valid || irq_valid_i),
            clk_i, rst_ni)

`ifndef SYNTHESIS
  // A request not taken stays with its payload, unless its vector was masked
  logic hwr_wait_q;
  hwr_req_t hwr_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hwr_wait_q <= 1'b0;
      hwr_last_q <= '0;
    end else begin
      hwr_wait_q <= hwr_valid_o && !hwr_ready_i && !clr_i;
      hwr_last_q <= hwr_o;
    end
  end

  `TN_ASSERT_IMPL(HwrStable, hwr_wait_q, msg_drop || (hwr_valid_o && (hwr_o == hwr_last_q)), clk_i,
                  rst_ni && !clr_i)
  `TN_COVER(RequestWithdrawn, hwr_wait_q && msg_drop, clk_i, rst_ni)
`endif

endmodule
