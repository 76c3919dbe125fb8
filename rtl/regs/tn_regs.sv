// Controller registers and the two register buses
//
// BAR0 arrives on AXI4-Lite and firmware on APB. Accesses to the NVMe
// registers and the firmware globals go to tn_regs_file, doorbell writes go
// to tn_qtab through a small FIFO so the write response never waits on the
// table, and everything else is forwarded on the register bus. One
// register-bus access is in flight at a time, shared round robin between AXI
// writes, AXI reads and APB.
module tn_regs
  import tn_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    output logic                   busy_o,
    input  logic                   pwr_run_i,
    input  logic                   pwr_exit_i,
    input  logic                   clr_i,
    input  logic                   flr_clr_i,
    // BAR0
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic      [BAR_AW-1:0] s_axil_awaddr_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic      [      31:0] s_axil_wdata_i,
    input  logic      [       3:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic      [       1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic      [BAR_AW-1:0] s_axil_araddr_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic      [      31:0] s_axil_rdata_o,
    output logic      [       1:0] s_axil_rresp_o,
    // Firmware APB
    input  logic                   apb_psel_i,
    input  logic                   apb_penable_i,
    input  logic                   apb_pwrite_i,
    input  logic      [APB_AW-1:0] apb_paddr_i,
    input  logic      [      31:0] apb_pwdata_i,
    input  logic      [       3:0] apb_pstrb_i,
    output logic                   apb_pready_o,
    output logic      [      31:0] apb_prdata_o,
    output logic                   apb_pslverr_o,
    output logic                   fw_irq_o,
    // Controller state
    output cc_t                    cc_o,
    input  csts_t                  csts_i,
    output aqa_t                   aqa_o,
    output haddr_t                 asq_o,
    output haddr_t                 acq_o,
    output arb_cfg_t               arb_cfg_o,
    output coal_cfg_t              coal_cfg_o,
    output slot_cfg_t              slot_cfg_o,
    output pwr_cfg_t               pwr_cfg_o,
    // Doorbells and events
    output logic                   db_valid_o,
    input  logic                   db_ready_i,
    output db_evt_t                db_o,
    input  logic                   dberr_valid_i,
    input  dberr_t                 dberr_i,
    input  fw_evt_t                fw_evt_i,
    // Register bus
    output logic                   qtab_rb_valid_o,
    input  logic                   qtab_rb_ready_i,
    output rb_req_t                qtab_rb_req_o,
    input  logic                   qtab_rb_rsp_valid_i,
    input  rb_rsp_t                qtab_rb_rsp_i,
    output logic                   cmd_rb_valid_o,
    input  logic                   cmd_rb_ready_i,
    output rb_req_t                cmd_rb_req_o,
    input  logic                   cmd_rb_rsp_valid_i,
    input  rb_rsp_t                cmd_rb_rsp_i,
    output logic                   ctl_rb_valid_o,
    input  logic                   ctl_rb_ready_i,
    output rb_req_t                ctl_rb_req_o,
    input  logic                   ctl_rb_rsp_valid_i,
    input  rb_rsp_t                ctl_rb_rsp_i,
    output logic                   irq_rb_valid_o,
    input  logic                   irq_rb_ready_i,
    output rb_req_t                irq_rb_req_o,
    input  logic                   irq_rb_rsp_valid_i,
    input  rb_rsp_t                irq_rb_rsp_i
);

  `include "tn_assert.svh"

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned DB_FIFO_DEPTH = 4;

  // Register bus sources and targets
  typedef enum logic [1:0] {
    SRC_AXW = 2'd0,
    SRC_AXR = 2'd1,
    SRC_APB = 2'd2
  } rb_src_e;

  localparam int unsigned NUM_TARGETS = 4;
  localparam int unsigned T_QTAB = 0;
  localparam int unsigned T_CMD = 1;
  localparam int unsigned T_CTL = 2;
  localparam int unsigned T_IRQ = 3;

  // ------------------------------------------------------------------
  // AXI4-Lite front end
  // ------------------------------------------------------------------
  logic aw_full_q, w_full_q, b_valid_q;
  logic [BAR_AW-1:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic ar_full_q, r_valid_q;
  logic [BAR_AW-1:0] ar_addr_q;
  logic [31:0] r_data_q;

  logic wr_ready;
  logic wr_local, wr_doorbell, wr_remote;
  logic wr_local_do, wr_doorbell_do, wr_done;
  logic rd_ready;
  logic rd_remote;
  logic rd_local_do, rd_done;
  logic [31:0] bar_rdata;

  // ------------------------------------------------------------------
  // APB front end
  // ------------------------------------------------------------------
  logic apb_busy_q, apb_done_q, apb_remote_q, apb_err_q;
  logic [31:0] apb_rdata_q;
  logic apb_start;
  logic apb_finish;
  logic apb_global, apb_mapped;
  logic [NUM_TARGETS-1:0] apb_target;
  logic [NUM_TARGETS-1:0] apb_target_q;
  rb_req_t apb_req_q;
  logic fw_write;
  logic [5:0] fw_word;
  logic [31:0] fw_rdata;
  logic fw_err;

  // ------------------------------------------------------------------
  // Register bus engine
  // ------------------------------------------------------------------
  logic eng_busy_q, eng_sent_q;
  rb_src_e eng_src_q, last_src_q;
  logic [NUM_TARGETS-1:0] eng_target_q;
  rb_req_t eng_req_q;
  logic [2:0] src_req;
  logic eng_grant;
  rb_src_e grant_src;
  logic [NUM_TARGETS-1:0] target_ready, target_rsp_valid;
  rb_rsp_t target_rsp;
  logic eng_take, eng_rsp;

  // Doorbell FIFO
  logic db_push, db_push_ready;
  logic [$clog2(DB_FIFO_DEPTH+1)-1:0] db_count;
  db_evt_t db_in;

  // ==================================================================
  // AXI4-Lite write channel
  // ==================================================================
  // pwr_run_i is low from reset until the first Q_RUN cycle
  assign s_axil_awready_o = pwr_run_i && !aw_full_q;
  assign s_axil_wready_o = pwr_run_i && !w_full_q;

  assign wr_ready = aw_full_q && w_full_q && !b_valid_q;
  assign wr_local = (aw_addr_q[BAR_AW-1:12] == 2'b00);
  assign wr_doorbell = (aw_addr_q[BAR_AW-1:12] == 2'b01);
  assign wr_remote = aw_addr_q[BAR_AW-1];

  assign wr_local_do = wr_ready && wr_local;
  assign wr_doorbell_do = wr_ready && wr_doorbell && db_push_ready;
  assign wr_done = wr_local_do || wr_doorbell_do || (eng_rsp && (eng_src_q == SRC_AXW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q  <= '0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (wr_done) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
      end else if (wr_done) begin
        w_full_q <= 1'b0;
      end

      if (wr_done) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = RESP_OKAY;

  // Doorbells
  // Offsets from 0x1800 up would name QID 256 and above, which does not fit
  // the 8-bit QID. They are sent as QID 255, which never exists, so tn_qtab
  // reports them as invalid.
  assign db_in.cq = aw_addr_q[2];
  assign db_in.qid = aw_addr_q[11] ? '1 : aw_addr_q[10:3];
  assign db_in.value = w_data_q[QPTR_W-1:0];
  assign db_push = wr_ready && wr_doorbell;

  tn_fifo #(
      .WIDTH($bits(db_evt_t)),
      .DEPTH(DB_FIFO_DEPTH)
  ) u_db_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (db_push),
      .in_ready_o (db_push_ready),
      .in_data_i  (db_in),
      .out_valid_o(db_valid_o),
      .out_ready_i(db_ready_i),
      .out_data_o (db_o),
      .count_o    (db_count)
  );

  // ==================================================================
  // AXI4-Lite read channel
  // ==================================================================
  assign s_axil_arready_o = pwr_run_i && !ar_full_q;

  assign rd_ready = ar_full_q && !r_valid_q;
  assign rd_remote = ar_addr_q[BAR_AW-1];
  assign rd_local_do = rd_ready && !rd_remote;
  assign rd_done = rd_local_do || (eng_rsp && (eng_src_q == SRC_AXR));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (rd_done) begin
        ar_full_q <= 1'b0;
      end

      if (rd_local_do) begin
        r_valid_q <= 1'b1;
        r_data_q  <= bar_rdata;
      end else if (eng_rsp && (eng_src_q == SRC_AXR)) begin
        r_valid_q <= 1'b1;
        r_data_q  <= target_rsp.rdata;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = RESP_OKAY;

  // ==================================================================
  // APB
  // ==================================================================
  assign apb_global = (apb_paddr_i[APB_AW-1:8] == 8'h00);

  always_comb begin
    apb_target = '0;
    if (apb_paddr_i[APB_AW-1:14] == 2'b01) begin
      apb_target[T_QTAB] = 1'b1;
    end else if (apb_paddr_i[APB_AW-1:12] == 4'h0) begin
      if (apb_paddr_i[11:10] != 2'b00) begin
        apb_target[T_CMD] = 1'b1;
      end else if (apb_paddr_i[9] == 1'b1) begin
        apb_target[T_IRQ] = 1'b1;
      end else if (apb_paddr_i[8] == 1'b1) begin
        apb_target[T_CTL] = 1'b1;
      end
    end
  end

  assign apb_mapped = apb_global || (apb_target != '0);
  // An access that waited through Q_STOPPED starts in Q_EXIT, so that its
  // PREADY can rise in the first Q_RUN cycle
  assign apb_start = apb_psel_i && !apb_busy_q && (pwr_run_i || pwr_exit_i);
  // The access ends only when PREADY is seen. PREADY is held low in the
  // Q-channel request cycle, and ending the access there would run it again.
  assign apb_finish = apb_psel_i && apb_penable_i && apb_pready_o;

  assign fw_write = apb_start && apb_global && apb_pwrite_i;
  assign fw_word = apb_paddr_i[7:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_busy_q   <= 1'b0;
      apb_done_q   <= 1'b0;
      apb_remote_q <= 1'b0;
      apb_err_q    <= 1'b0;
      apb_rdata_q  <= '0;
      apb_target_q <= '0;
      apb_req_q    <= '0;
    end else begin
      if (apb_start) begin
        apb_busy_q <= 1'b1;
        apb_target_q <= apb_target;
        apb_req_q <= '{
            write: apb_pwrite_i,
            addr: apb_paddr_i,
            wdata: apb_pwdata_i,
            strb: apb_pstrb_i
        };
        if (apb_target != '0) begin
          apb_remote_q <= 1'b1;
        end else begin
          apb_done_q  <= 1'b1;
          apb_rdata_q <= (apb_global && !apb_pwrite_i) ? fw_rdata : '0;
          apb_err_q   <= !apb_mapped || (apb_global && fw_err);
        end
      end else if (eng_rsp && (eng_src_q == SRC_APB)) begin
        apb_remote_q <= 1'b0;
        apb_done_q   <= 1'b1;
        apb_rdata_q  <= target_rsp.rdata;
        apb_err_q    <= target_rsp.err;
      end else if (apb_finish) begin
        apb_busy_q <= 1'b0;
        apb_done_q <= 1'b0;
      end
    end
  end

  assign apb_pready_o  = apb_done_q && pwr_run_i;
  assign apb_prdata_o  = apb_rdata_q;
  assign apb_pslverr_o = apb_err_q;

  // ==================================================================
  // Register file
  // ==================================================================
  tn_regs_file u_file (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flr_clr_i    (flr_clr_i),
      .host_write_i (wr_local_do),
      .host_waddr_i (aw_addr_q[11:2]),
      .host_wdata_i (w_data_q),
      .host_raddr_i (ar_addr_q[BAR_AW-1:2]),
      .host_rdata_o (bar_rdata),
      .fw_write_i   (fw_write),
      .fw_word_i    (fw_word),
      .fw_wdata_i   (apb_pwdata_i),
      .fw_rdata_o   (fw_rdata),
      .fw_err_o     (fw_err),
      .fw_irq_o     (fw_irq_o),
      .cc_o         (cc_o),
      .csts_i       (csts_i),
      .aqa_o        (aqa_o),
      .asq_o        (asq_o),
      .acq_o        (acq_o),
      .arb_cfg_o    (arb_cfg_o),
      .coal_cfg_o   (coal_cfg_o),
      .slot_cfg_o   (slot_cfg_o),
      .pwr_cfg_o    (pwr_cfg_o),
      .dberr_valid_i(dberr_valid_i),
      .dberr_i      (dberr_i),
      .fw_evt_i     (fw_evt_i)
  );

  // ==================================================================
  // Register bus engine
  // ==================================================================
  assign src_req[SRC_AXW] = wr_ready && wr_remote && !(eng_busy_q && (eng_src_q == SRC_AXW));
  assign src_req[SRC_AXR] = rd_ready && rd_remote && !(eng_busy_q && (eng_src_q == SRC_AXR));
  assign src_req[SRC_APB] = apb_remote_q && !(eng_busy_q && (eng_src_q == SRC_APB));

  // Round robin, starting after the last source served
  always_comb begin
    grant_src = SRC_AXW;
    case (last_src_q)
      SRC_AXW: grant_src = src_req[SRC_AXR] ? SRC_AXR : (src_req[SRC_APB] ? SRC_APB : SRC_AXW);
      SRC_AXR: grant_src = src_req[SRC_APB] ? SRC_APB : (src_req[SRC_AXW] ? SRC_AXW : SRC_AXR);
      SRC_APB: grant_src = src_req[SRC_AXW] ? SRC_AXW : (src_req[SRC_AXR] ? SRC_AXR : SRC_APB);
      default: grant_src = src_req[SRC_AXW] ? SRC_AXW : (src_req[SRC_AXR] ? SRC_AXR : SRC_APB);
    endcase
  end

  assign eng_grant = !eng_busy_q && (src_req != '0);

  assign target_ready = {irq_rb_ready_i, ctl_rb_ready_i, cmd_rb_ready_i, qtab_rb_ready_i};
  assign target_rsp_valid = {
    irq_rb_rsp_valid_i, ctl_rb_rsp_valid_i, cmd_rb_rsp_valid_i, qtab_rb_rsp_valid_i
  };

  always_comb begin
    target_rsp = '0;
    case (1'b1)
      eng_target_q[T_QTAB]: target_rsp = qtab_rb_rsp_i;
      eng_target_q[T_CMD]:  target_rsp = cmd_rb_rsp_i;
      eng_target_q[T_CTL]:  target_rsp = ctl_rb_rsp_i;
      eng_target_q[T_IRQ]:  target_rsp = irq_rb_rsp_i;
      default:              target_rsp = '0;
    endcase
  end

  assign eng_take = eng_busy_q && !eng_sent_q && ((target_ready & eng_target_q) != '0);
  // A response is only taken while we wait for one, so a stray one is ignored
  assign eng_rsp  = eng_busy_q && eng_sent_q && ((target_rsp_valid & eng_target_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_busy_q   <= 1'b0;
      eng_sent_q   <= 1'b0;
      eng_src_q    <= SRC_AXW;
      last_src_q   <= SRC_APB;
      eng_target_q <= '0;
      eng_req_q    <= '0;
    end else begin
      if (eng_grant) begin
        eng_busy_q <= 1'b1;
        eng_sent_q <= 1'b0;
        eng_src_q  <= grant_src;
        last_src_q <= grant_src;
        case (grant_src)
          SRC_AXW: begin
            eng_target_q <= NUM_TARGETS'(1) << T_IRQ;
            eng_req_q <= '{
                write: 1'b1,
                addr: RB_AW'({aw_addr_q[BAR_AW-1:2], 2'b00}),
                wdata: w_data_q,
                strb: 4'hF
            };
          end
          SRC_AXR: begin
            eng_target_q <= NUM_TARGETS'(1) << T_IRQ;
            eng_req_q <= '{
                write: 1'b0,
                addr: RB_AW'({ar_addr_q[BAR_AW-1:2], 2'b00}),
                wdata: '0,
                strb: 4'hF
            };
          end
          SRC_APB: begin
            eng_target_q <= apb_target_q;
            eng_req_q    <= apb_req_q;
          end
          default: ;
        endcase
      end else if (eng_take) begin
        eng_sent_q <= 1'b1;
      end else if (eng_rsp) begin
        eng_busy_q <= 1'b0;
        eng_sent_q <= 1'b0;
      end
    end
  end

  assign qtab_rb_valid_o = eng_busy_q && !eng_sent_q && eng_target_q[T_QTAB];
  assign cmd_rb_valid_o = eng_busy_q && !eng_sent_q && eng_target_q[T_CMD];
  assign ctl_rb_valid_o = eng_busy_q && !eng_sent_q && eng_target_q[T_CTL];
  assign irq_rb_valid_o = eng_busy_q && !eng_sent_q && eng_target_q[T_IRQ];
  assign qtab_rb_req_o = eng_req_q;
  assign cmd_rb_req_o = eng_req_q;
  assign ctl_rb_req_o = eng_req_q;
  assign irq_rb_req_o = eng_req_q;

  // Anything in hand keeps the Q-channel from accepting
  assign busy_o = aw_full_q || w_full_q || b_valid_q || ar_full_q || r_valid_q || apb_busy_q
      || eng_busy_q;

  // Checks
  `TN_ASSERT_HANDSHAKE(RegsBStable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(RegsRStable, s_axil_rvalid_o, s_axil_rready_i, {
                       s_axil_rdata_o, s_axil_rresp_o}, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(RegsQtabRbStable, qtab_rb_valid_o, qtab_rb_ready_i, qtab_rb_req_o, clk_i,
                       rst_ni)
  `TN_ASSERT_HANDSHAKE(RegsCmdRbStable, cmd_rb_valid_o, cmd_rb_ready_i, cmd_rb_req_o, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(RegsCtlRbStable, ctl_rb_valid_o, ctl_rb_ready_i, ctl_rb_req_o, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(RegsIrqRbStable, irq_rb_valid_o, irq_rb_ready_i, irq_rb_req_o, clk_i, rst_ni)
  `TN_ASSERT_ONEHOT0(RegsOneTarget, eng_target_q, clk_i, rst_ni)
  `TN_ASSERT_ONEHOT0(RegsOneRbValid, {qtab_rb_valid_o, cmd_rb_valid_o, ctl_rb_valid_o,
                                      irq_rb_valid_o}, clk_i, rst_ni)
  `TN_ASSERT(RegsNoStrayRsp, (target_rsp_valid & ~(eng_target_q &{NUM_TARGETS{eng_sent_q}})) == '0,
             clk_i, rst_ni)
  `TN_ASSERT(RegsBusyTargetKnown, !eng_busy_q || (eng_target_q != '0), clk_i, rst_ni)
  `TN_ASSERT(RegsDbFifoInRange, 32'(db_count) <= DB_FIFO_DEPTH, clk_i, rst_ni)
  `TN_COVER(RegsPartialStrobe, s_axil_wvalid_i && s_axil_wready_o && (s_axil_wstrb_i != 4'hF),
            clk_i, rst_ni)
  `TN_COVER(RegsDoorbellBackpressure, wr_ready && wr_doorbell && !db_push_ready, clk_i, rst_ni)
  `TN_COVER(RegsRbContention, eng_grant && ($countones(src_req) > 1), clk_i, rst_ni)

endmodule
