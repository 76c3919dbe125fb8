// Controller and firmware register file
//
// The NVMe controller registers of BAR0 and the firmware globals of the APB
// space live here, with their read multiplexers. tn_regs decodes both buses
// and hands us one write strobe per bus, so we only hold state, apply the
// write rules of CC and the admin queue registers, and collect events.
module tn_regs_file
  import tn_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flr_clr_i,
    // BAR0 registers
    input  logic                   host_write_i,
    input  logic      [      11:2] host_waddr_i,
    input  logic      [      31:0] host_wdata_i,
    input  logic      [BAR_AW-1:2] host_raddr_i,
    output logic      [      31:0] host_rdata_o,
    // Firmware globals
    input  logic                   fw_write_i,
    input  logic      [       5:0] fw_word_i,
    input  logic      [      31:0] fw_wdata_i,
    output logic      [      31:0] fw_rdata_o,
    output logic                   fw_err_o,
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
    // Events
    input  logic                   dberr_valid_i,
    input  dberr_t                 dberr_i,
    input  fw_evt_t                fw_evt_i
);

  `include "tn_assert.svh"

  localparam int unsigned EVT_W = $bits(fw_evt_t);
  localparam logic [31:0] FW_ID = 32'h544E_0100;
  localparam logic [15:0] COAL_TICK_RESET = 16'd48000;
  localparam logic [3:0] HYST_RESET = 4'd2;
  localparam logic [15:0] IDLE_THR_RESET = 16'd256;

  // CAP: MQES, CQR, AMS = weighted round robin with urgent, TO = 10 s
  localparam logic [31:0] CAP_LO = {8'h14, 5'd0, 2'b01, 1'b1, 16'(MQES)};
  // CAP: CSS = NVM command set
  localparam logic [31:0] CAP_HI = 32'h0000_0020;
  localparam logic [31:0] VS_VALUE = 32'h0002_0000;

  // Host registers
  cc_t cc_q;
  aqa_t aqa_q;
  logic [HADDR_W-1:PAGE_SHIFT] asq_q;
  logic [HADDR_W-1:PAGE_SHIFT] acq_q;

  // Firmware registers
  logic [EVT_W-1:0] evt_status_q, evt_status_d;
  logic [EVT_W-1:0] evt_clear;
  logic [EVT_W-1:0] evt_enable_q;
  dberr_t dberr_info_q;
  logic fw_irq_q;
  logic [BADDR_W-1:PAGE_SHIFT] slot_base_q;
  logic [7:0] slot_count_q;
  logic [2:0] arb_ab_q;
  logic [7:0] arb_lpw_q, arb_mpw_q, arb_hpw_q;
  logic [7:0] coal_thr_q, coal_time_q;
  logic [15:0] coal_tick_q;
  logic [ 3:0] pwr_hyst_q;
  logic [15:0] pwr_idle_thr_q;

  function automatic logic [31:0] cc_view(cc_t cc);
    logic [31:0] word;
    word        = '0;
    word[0]     = cc.en;
    word[6:4]   = cc.css;
    word[10:7]  = cc.mps;
    word[13:11] = cc.ams;
    word[15:14] = cc.shn;
    word[19:16] = cc.iosqes;
    word[23:20] = cc.iocqes;
    return word;
  endfunction

  // ==================================================================
  // BAR0 reads
  // ==================================================================
  always_comb begin
    host_rdata_o = '0;
    if (host_raddr_i[BAR_AW-1:12] == 2'b00) begin
      case (host_raddr_i[11:2])
        10'h000: host_rdata_o = CAP_LO;
        10'h001: host_rdata_o = CAP_HI;
        10'h002: host_rdata_o = VS_VALUE;
        10'h005: host_rdata_o = cc_view(cc_q);
        10'h007: host_rdata_o = 32'(csts_i);
        10'h009: host_rdata_o = {4'd0, aqa_q.acqs, 4'd0, aqa_q.asqs};
        10'h00A: host_rdata_o = {asq_q[31:PAGE_SHIFT], 12'd0};
        10'h00B: host_rdata_o = asq_q[HADDR_W-1:32];
        10'h00C: host_rdata_o = {acq_q[31:PAGE_SHIFT], 12'd0};
        10'h00D: host_rdata_o = acq_q[HADDR_W-1:32];
        default: host_rdata_o = '0;
      endcase
    end
  end

  // ==================================================================
  // BAR0 writes
  // ==================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_q  <= '0;
      aqa_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
    end else if (flr_clr_i) begin
      cc_q  <= '0;
      aqa_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
    end else if (host_write_i) begin
      case (host_waddr_i[11:2])
        10'h005: begin
          // Only EN clears and SHN changes are taken unless the controller
          // is fully disabled, so a reset in progress can't be re-enabled.
          if (!cc_q.en && !csts_i.rdy) begin
            cc_q.en     <= host_wdata_i[0];
            cc_q.css    <= host_wdata_i[6:4];
            cc_q.mps    <= host_wdata_i[10:7];
            cc_q.ams    <= host_wdata_i[13:11];
            cc_q.shn    <= host_wdata_i[15:14];
            cc_q.iosqes <= host_wdata_i[19:16];
            cc_q.iocqes <= host_wdata_i[23:20];
          end else begin
            cc_q.en  <= cc_q.en && host_wdata_i[0];
            cc_q.shn <= host_wdata_i[15:14];
          end
        end
        10'h009: begin
          if (!cc_q.en) begin
            aqa_q.asqs <= host_wdata_i[11:0];
            aqa_q.acqs <= host_wdata_i[27:16];
          end
        end
        10'h00A: if (!cc_q.en) asq_q[31:PAGE_SHIFT] <= host_wdata_i[31:PAGE_SHIFT];
        10'h00B: if (!cc_q.en) asq_q[HADDR_W-1:32] <= host_wdata_i;
        10'h00C: if (!cc_q.en) acq_q[31:PAGE_SHIFT] <= host_wdata_i[31:PAGE_SHIFT];
        10'h00D: if (!cc_q.en) acq_q[HADDR_W-1:32] <= host_wdata_i;
        default: ;
      endcase
    end
  end

  assign cc_o  = cc_q;
  assign aqa_o = aqa_q;
  assign asq_o = {asq_q, 12'd0};
  assign acq_o = {acq_q, 12'd0};

  // ==================================================================
  // Firmware reads
  // ==================================================================
  always_comb begin
    fw_rdata_o = '0;
    fw_err_o   = 1'b0;
    case (fw_word_i)
      6'h00:   fw_rdata_o = FW_ID;
      6'h01:   fw_rdata_o = 32'(evt_status_q);
      6'h02:   fw_rdata_o = 32'(evt_enable_q);
      6'h03:   fw_rdata_o = 32'(dberr_info_q);
      6'h04:   fw_rdata_o = {slot_base_q[31:PAGE_SHIFT], 12'd0};
      6'h05:   fw_rdata_o = 32'(slot_base_q[BADDR_W-1:32]);
      6'h06:   fw_rdata_o = 32'(slot_count_q);
      6'h07:   fw_rdata_o = {arb_hpw_q, arb_mpw_q, arb_lpw_q, 5'd0, arb_ab_q};
      6'h08:   fw_rdata_o = {16'd0, coal_time_q, coal_thr_q};
      6'h09:   fw_rdata_o = {16'd0, coal_tick_q};
      6'h0A:   fw_rdata_o = {pwr_idle_thr_q, 12'd0, pwr_hyst_q};
      6'h0B:   fw_rdata_o = 32'(csts_i);
      6'h0C:   fw_rdata_o = cc_view(cc_q);
      6'h0D:   fw_rdata_o = SGL_SUPPORT;
      default: fw_err_o = 1'b1;
    endcase
  end

  // ==================================================================
  // Firmware writes and events
  // ==================================================================
  // A new event wins over a clear of the same bit
  assign evt_clear = (fw_write_i && (fw_word_i == 6'h01)) ? fw_wdata_i[EVT_W-1:0] : '0;
  assign evt_status_d = (evt_status_q & ~evt_clear) | EVT_W'(fw_evt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_status_q   <= '0;
      evt_enable_q   <= '0;
      dberr_info_q   <= '0;
      fw_irq_q       <= 1'b0;
      slot_base_q    <= '0;
      slot_count_q   <= 8'(NUM_SLOTS);
      arb_ab_q       <= '0;
      arb_lpw_q      <= '0;
      arb_mpw_q      <= '0;
      arb_hpw_q      <= '0;
      coal_thr_q     <= '0;
      coal_time_q    <= '0;
      coal_tick_q    <= COAL_TICK_RESET;
      pwr_hyst_q     <= HYST_RESET;
      pwr_idle_thr_q <= IDLE_THR_RESET;
    end else begin
      evt_status_q <= evt_status_d;
      fw_irq_q     <= (evt_status_d & evt_enable_q) != '0;

      // Keep the first invalid doorbell since bit 0 was cleared
      if (dberr_valid_i && !(evt_status_q[0] && !evt_clear[0])) begin
        dberr_info_q <= dberr_i;
      end

      if (fw_write_i) begin
        case (fw_word_i)
          6'h02:   evt_enable_q <= fw_wdata_i[EVT_W-1:0];
          6'h04:   slot_base_q[31:PAGE_SHIFT] <= fw_wdata_i[31:PAGE_SHIFT];
          6'h05:   slot_base_q[BADDR_W-1:32] <= fw_wdata_i[BADDR_W-33:0];
          6'h06: begin
            if (!csts_i.rdy && (fw_wdata_i != '0) && (fw_wdata_i <= NUM_SLOTS)) begin
              slot_count_q <= fw_wdata_i[7:0];
            end
          end
          6'h07: begin
            arb_ab_q  <= fw_wdata_i[2:0];
            arb_lpw_q <= fw_wdata_i[15:8];
            arb_mpw_q <= fw_wdata_i[23:16];
            arb_hpw_q <= fw_wdata_i[31:24];
          end
          6'h08: begin
            coal_thr_q  <= fw_wdata_i[7:0];
            coal_time_q <= fw_wdata_i[15:8];
          end
          6'h09:   coal_tick_q <= fw_wdata_i[15:0];
          6'h0A: begin
            pwr_hyst_q     <= fw_wdata_i[3:0];
            pwr_idle_thr_q <= fw_wdata_i[31:16];
          end
          default: ;
        endcase
      end
    end
  end

  assign fw_irq_o = fw_irq_q;

  assign arb_cfg_o = '{
          wrr: (cc_q.ams == 3'd1),
          hpw: arb_hpw_q,
          mpw: arb_mpw_q,
          lpw: arb_lpw_q,
          ab: arb_ab_q
      };
  assign coal_cfg_o = '{tick_cycles: coal_tick_q, time_ticks: coal_time_q, thr: coal_thr_q};
  assign slot_cfg_o = '{base: {slot_base_q, 12'd0}, count: slot_count_q};
  assign pwr_cfg_o = '{hyst: pwr_hyst_q, idle_thr: pwr_idle_thr_q};

  // Checks
  `TN_ASSERT(RegsSlotCountInRange, (slot_count_q != '0) && (slot_count_q <= 8'(NUM_SLOTS)), clk_i,
             rst_ni)
  `TN_ASSERT(RegsAdminBaseAligned, (asq_o[PAGE_SHIFT-1:0] == '0) && (acq_o[PAGE_SHIFT-1:0] == '0),
             clk_i, rst_ni)

endmodule
