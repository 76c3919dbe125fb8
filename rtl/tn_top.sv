// Trefoil-NVMe controller top
//
// We fetch submission entries from host memory, check them, move data
// between host memory and the flash buffer in 4 KiB slots, hand flash work
// to the back end and post completions and MSI-X messages. Each of the nine
// datapath units runs on its own gated clock from tn_pwr. tn_regs, tn_ctl
// and tn_pwr stay on the root clock, which the chip power controller stops
// in the Q-channel's stopped state.
module tn_top
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // BAR0 AXI4-Lite slave
    input  logic              s_axil_awvalid_i,
    output logic              s_axil_awready_o,
    input  logic [BAR_AW-1:0] s_axil_awaddr_i,
    input  logic              s_axil_wvalid_i,
    output logic              s_axil_wready_o,
    input  logic [      31:0] s_axil_wdata_i,
    input  logic [       3:0] s_axil_wstrb_i,
    output logic              s_axil_bvalid_o,
    input  logic              s_axil_bready_i,
    output logic [       1:0] s_axil_bresp_o,
    input  logic              s_axil_arvalid_i,
    output logic              s_axil_arready_o,
    input  logic [BAR_AW-1:0] s_axil_araddr_i,
    output logic              s_axil_rvalid_o,
    input  logic              s_axil_rready_i,
    output logic [      31:0] s_axil_rdata_o,
    output logic [       1:0] s_axil_rresp_o,

    // Host memory AXI4 master
    output logic               m_host_awvalid_o,
    input  logic               m_host_awready_i,
    output logic [  RID_W-1:0] m_host_awid_o,
    output logic [HADDR_W-1:0] m_host_awaddr_o,
    output logic [        7:0] m_host_awlen_o,
    output logic [        2:0] m_host_awsize_o,
    output logic [        1:0] m_host_awburst_o,
    output logic               m_host_wvalid_o,
    input  logic               m_host_wready_i,
    output logic [ DATA_W-1:0] m_host_wdata_o,
    output logic [ STRB_W-1:0] m_host_wstrb_o,
    output logic               m_host_wlast_o,
    input  logic               m_host_bvalid_i,
    output logic               m_host_bready_o,
    input  logic [  RID_W-1:0] m_host_bid_i,
    input  logic [        1:0] m_host_bresp_i,
    output logic               m_host_arvalid_o,
    input  logic               m_host_arready_i,
    output logic [  RID_W-1:0] m_host_arid_o,
    output logic [HADDR_W-1:0] m_host_araddr_o,
    output logic [        7:0] m_host_arlen_o,
    output logic [        2:0] m_host_arsize_o,
    output logic [        1:0] m_host_arburst_o,
    input  logic               m_host_rvalid_i,
    output logic               m_host_rready_o,
    input  logic [  RID_W-1:0] m_host_rid_i,
    input  logic [ DATA_W-1:0] m_host_rdata_i,
    input  logic [        1:0] m_host_rresp_i,
    input  logic               m_host_rlast_i,
    input  logic               m_host_ruser_i,

    // PCIe side band
    input  logic msix_en_i,
    input  logic msix_fmask_i,
    input  logic flr_req_i,
    output logic flr_done_o,

    // Back end
    output logic       be_desc_valid_o,
    input  logic       be_desc_ready_i,
    output be_desc_t   be_desc_o,
    input  logic       be_rsp_valid_i,
    output logic       be_rsp_ready_o,
    input  be_rsp_t    be_rsp_i,
    output logic       be_cancel_valid_o,
    input  logic       be_cancel_ready_i,
    output be_cancel_t be_cancel_o,

    // Buffer AXI4 master
    output logic               m_buf_awvalid_o,
    input  logic               m_buf_awready_i,
    output logic [  BID_W-1:0] m_buf_awid_o,
    output logic [BADDR_W-1:0] m_buf_awaddr_o,
    output logic [        7:0] m_buf_awlen_o,
    output logic [        2:0] m_buf_awsize_o,
    output logic [        1:0] m_buf_awburst_o,
    output logic               m_buf_wvalid_o,
    input  logic               m_buf_wready_i,
    output logic [ DATA_W-1:0] m_buf_wdata_o,
    output logic [ STRB_W-1:0] m_buf_wstrb_o,
    output logic               m_buf_wlast_o,
    input  logic               m_buf_bvalid_i,
    output logic               m_buf_bready_o,
    input  logic [  BID_W-1:0] m_buf_bid_i,
    input  logic [        1:0] m_buf_bresp_i,
    output logic               m_buf_arvalid_o,
    input  logic               m_buf_arready_i,
    output logic [  BID_W-1:0] m_buf_arid_o,
    output logic [BADDR_W-1:0] m_buf_araddr_o,
    output logic [        7:0] m_buf_arlen_o,
    output logic [        2:0] m_buf_arsize_o,
    output logic [        1:0] m_buf_arburst_o,
    input  logic               m_buf_rvalid_i,
    output logic               m_buf_rready_o,
    input  logic [  BID_W-1:0] m_buf_rid_i,
    input  logic [ DATA_W-1:0] m_buf_rdata_i,
    input  logic [        1:0] m_buf_rresp_i,
    input  logic               m_buf_rlast_i,

    // Firmware APB slave
    input  logic              apb_psel_i,
    input  logic              apb_penable_i,
    input  logic              apb_pwrite_i,
    input  logic [APB_AW-1:0] apb_paddr_i,
    input  logic [      31:0] apb_pwdata_i,
    input  logic [       3:0] apb_pstrb_i,
    output logic              apb_pready_o,
    output logic [      31:0] apb_prdata_o,
    output logic              apb_pslverr_o,
    output logic              fw_irq_o,

    // Power
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,
    output logic aspm_idle_o
);

  `include "tn_assert.svh"

  // ------------------------------------------------------------------
  // Reset and clocks
  // ------------------------------------------------------------------
  logic rst_n;
  logic [NUM_UNITS-1:0] unit_req;
  logic [NUM_UNITS-1:0] unit_busy;
  logic [NUM_UNITS-1:0] unit_wake;
  logic [NUM_UNITS-1:0] gclk;
  logic pwr_run;
  logic pwr_exit;
  logic regs_busy;
  logic ctl_busy;
  logic bus_wake;
  logic ram_ret;

  tn_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_n)
  );

  // ------------------------------------------------------------------
  // Channels between units
  // ------------------------------------------------------------------
  // Controller state
  cc_t cc;
  csts_t csts;
  aqa_t aqa;
  haddr_t asq;
  haddr_t acq;
  arb_cfg_t arb_cfg;
  coal_cfg_t coal_cfg;
  slot_cfg_t slot_cfg;
  pwr_cfg_t pwr_cfg;
  logic ctl_clr;
  logic ctl_flr_clr;
  logic ctl_rdy;
  logic fetch_en;
  logic dispatch_en;
  logic cpl_en;
  logic reset_active;
  logic hrd_en;
  logic cancel_one_valid;
  logic cancel_one_ready;
  tag_t cancel_one;
  logic adm_load;
  logic adm_load_done;
  fw_evt_t fw_evt;

  // Register bus
  logic qtab_rb_valid, qtab_rb_ready, qtab_rb_rsp_valid;
  rb_req_t qtab_rb_req;
  rb_rsp_t qtab_rb_rsp;
  logic cmd_rb_valid, cmd_rb_ready, cmd_rb_rsp_valid;
  rb_req_t cmd_rb_req;
  rb_rsp_t cmd_rb_rsp;
  logic ctl_rb_valid, ctl_rb_ready, ctl_rb_rsp_valid;
  rb_req_t ctl_rb_req;
  rb_rsp_t ctl_rb_rsp;
  logic irq_rb_valid, irq_rb_ready, irq_rb_rsp_valid;
  rb_req_t irq_rb_req;
  rb_rsp_t irq_rb_rsp;

  // Doorbells
  logic db_valid, db_ready;
  db_evt_t db;
  logic dberr_valid;
  dberr_t dberr;

  // Arbitration and fetch
  logic [NUM_Q-1:0] sq_pending, sq_waiting;
  prio_e [NUM_Q-1:0] sq_prio;
  logic grant_valid, grant_ready;
  grant_t grant;
  logic   refund_valid;
  grant_t refund;
  logic admin_tag_avail, io_tag_avail;
  logic rsv_valid, rsv_ready, rsv_rsp_valid;
  rsv_req_t rsv;
  rsv_rsp_t rsv_rsp;
  logic fdone_valid, fdone_ready;
  fdone_t fdone;
  logic sqe_valid, sqe_ready;
  sqe_msg_t sqe;
  logic cinfo_valid;
  cinfo_wr_t cinfo;
  logic [TAG_W:0] tags_inflight;

  // Queue creation
  logic qop_valid, qop_ready, qop_rsp_valid;
  qop_req_t qop;
  status_t  qop_rsp;

  // Completion
  logic cpl_valid, cpl_ready;
  cpl_req_t cpl;
  logic cpl_note_valid;
  seq_t cpl_note_seq;
  logic cqp_valid, cqp_ready, cqp_rsp_valid;
  cqp_req_t cqp;
  cqp_rsp_t cqp_rsp;
  logic sqh_valid, sqh_ready, sqh_rsp_valid;
  sqh_req_t sqh;
  sqh_rsp_t sqh_rsp;
  logic drain_valid, drain_ready;
  qid_t drain_qid;
  logic [NUM_Q-1:0] cq_parked;
  logic [TAG_W:0] parked_count;
  logic [TAG_W:0] held_count;
  logic tag_free_valid, tag_free_ready;
  tag_t tag_free;
  logic irq_valid, irq_ready;
  vec_t irq_vec;

  // PRP and data movement
  logic prp_valid, prp_ready;
  prp_req_t prp;
  logic prpc_valid, prpc_ready;
  prp_chunk_t prpc;
  logic prp_skip_valid, prp_skip_ready;
  tag_t prp_skip;
  logic dmac_valid, dmac_ready;
  dma_chunk_t dmac;
  logic dgo_valid, dgo_ready;
  dma_go_t dgo;
  logic devt_valid, devt_ready;
  dma_evt_t devt;

  // Host AXI clients
  logic sqf_rd_valid, sqf_rd_ready, sqf_rdb_valid, sqf_rdb_ready;
  hrd_req_t  sqf_rd;
  hrd_beat_t sqf_rdb;
  logic prp_rd_valid, prp_rd_ready, prp_rdb_valid, prp_rdb_ready;
  hrd_req_t  prp_rd;
  hrd_beat_t prp_rdb;
  logic dma_rd_valid, dma_rd_ready, dma_rdb_valid, dma_rdb_ready;
  hrd_req_t  dma_rd;
  hrd_beat_t dma_rdb;
  logic dma_wr_valid, dma_wr_ready, dma_wrb_valid, dma_wrb_ready;
  hwr_req_t  dma_wr;
  hwr_beat_t dma_wrb;
  logic cq_wr_valid, cq_wr_ready, cq_wrb_valid, cq_wrb_ready;
  hwr_req_t  cq_wr;
  hwr_beat_t cq_wrb;
  logic irq_wr_valid, irq_wr_ready, irq_wrb_valid, irq_wrb_ready;
  hwr_req_t irq_wr;
  hwr_beat_t irq_wrb;

  // Abort hook
  abort_slot_t [ABORT_SLOTS-1:0] abort_slots;
  logic abort_hit_valid;
  abort_hit_t abort_hit;

  // Unit status
  logic sqf_idle, cmd_idle, prp_idle, dma_idle, hif_idle, cq_idle, irq_idle;
  logic inst_idle;
  logic evt_sqe_rd_err, evt_host_wr_err, evt_stray;
  logic evt_admin_cmd, evt_xfer_done, evt_mb_refused;
  logic evt_enabled, evt_reset_quiet, evt_shutdown_quiet, evt_abort_done;

  // ------------------------------------------------------------------
  // Always-on control: registers, sequencer, power
  // ------------------------------------------------------------------
  tn_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .busy_o             (regs_busy),
      .pwr_run_i          (pwr_run),
      .pwr_exit_i         (pwr_exit),
      .clr_i              (ctl_clr),
      .flr_clr_i          (ctl_flr_clr),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .apb_psel_i         (apb_psel_i),
      .apb_penable_i      (apb_penable_i),
      .apb_pwrite_i       (apb_pwrite_i),
      .apb_paddr_i        (apb_paddr_i),
      .apb_pwdata_i       (apb_pwdata_i),
      .apb_pstrb_i        (apb_pstrb_i),
      .apb_pready_o       (apb_pready_o),
      .apb_prdata_o       (apb_prdata_o),
      .apb_pslverr_o      (apb_pslverr_o),
      .fw_irq_o           (fw_irq_o),
      .cc_o               (cc),
      .csts_i             (csts),
      .aqa_o              (aqa),
      .asq_o              (asq),
      .acq_o              (acq),
      .arb_cfg_o          (arb_cfg),
      .coal_cfg_o         (coal_cfg),
      .slot_cfg_o         (slot_cfg),
      .pwr_cfg_o          (pwr_cfg),
      .db_valid_o         (db_valid),
      .db_ready_i         (db_ready),
      .db_o               (db),
      .dberr_valid_i      (dberr_valid),
      .dberr_i            (dberr),
      .fw_evt_i           (fw_evt),
      .qtab_rb_valid_o    (qtab_rb_valid),
      .qtab_rb_ready_i    (qtab_rb_ready),
      .qtab_rb_req_o      (qtab_rb_req),
      .qtab_rb_rsp_valid_i(qtab_rb_rsp_valid),
      .qtab_rb_rsp_i      (qtab_rb_rsp),
      .cmd_rb_valid_o     (cmd_rb_valid),
      .cmd_rb_ready_i     (cmd_rb_ready),
      .cmd_rb_req_o       (cmd_rb_req),
      .cmd_rb_rsp_valid_i (cmd_rb_rsp_valid),
      .cmd_rb_rsp_i       (cmd_rb_rsp),
      .ctl_rb_valid_o     (ctl_rb_valid),
      .ctl_rb_ready_i     (ctl_rb_ready),
      .ctl_rb_req_o       (ctl_rb_req),
      .ctl_rb_rsp_valid_i (ctl_rb_rsp_valid),
      .ctl_rb_rsp_i       (ctl_rb_rsp),
      .irq_rb_valid_o     (irq_rb_valid),
      .irq_rb_ready_i     (irq_rb_ready),
      .irq_rb_req_o       (irq_rb_req),
      .irq_rb_rsp_valid_i (irq_rb_rsp_valid),
      .irq_rb_rsp_i       (irq_rb_rsp)
  );

  assign fw_evt = '{
          mb_refused: evt_mb_refused,
          abort_done: evt_abort_done,
          shutdown_quiet: evt_shutdown_quiet,
          reset_quiet: evt_reset_quiet,
          enabled: evt_enabled,
          stray_beat: evt_stray,
          host_wr_err: evt_host_wr_err,
          sqe_rd_err: evt_sqe_rd_err,
          xfer_done: evt_xfer_done,
          admin_cmd: evt_admin_cmd,
          inv_db: dberr_valid
      };

  tn_ctl u_ctl (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .busy_o              (ctl_busy),
      .cc_i                (cc),
      .csts_o              (csts),
      .flr_req_i           (flr_req_i),
      .flr_done_o          (flr_done_o),
      .fatal_i             (evt_sqe_rd_err | evt_host_wr_err),
      .clr_o               (ctl_clr),
      .flr_clr_o           (ctl_flr_clr),
      .rdy_o               (ctl_rdy),
      .fetch_en_o          (fetch_en),
      .dispatch_en_o       (dispatch_en),
      .cpl_en_o            (cpl_en),
      .hrd_en_o            (hrd_en),
      .reset_active_o      (reset_active),
      .adm_load_o          (adm_load),
      .adm_load_done_i     (adm_load_done),
      .be_cancel_valid_o   (be_cancel_valid_o),
      .be_cancel_ready_i   (be_cancel_ready_i),
      .be_cancel_o         (be_cancel_o),
      .be_desc_valid_i     (be_desc_valid_o),
      .be_desc_ready_i     (be_desc_ready_i),
      .cancel_one_valid_i  (cancel_one_valid),
      .cancel_one_ready_o  (cancel_one_ready),
      .cancel_one_tag_i    (cancel_one),
      .sqf_idle_i          (sqf_idle),
      .cmd_idle_i          (cmd_idle),
      .prp_idle_i          (prp_idle),
      .dma_idle_i          (dma_idle),
      .hif_idle_i          (hif_idle),
      .cq_idle_i           (cq_idle),
      .tags_inflight_i     (tags_inflight),
      .parked_count_i      (parked_count),
      .held_count_i        (held_count),
      .io_fetch_i          (sqe_valid && sqe_ready && (sqe.sqid != '0)),
      .io_fetch_seq_i      (sqe.seq),
      .cpl_note_valid_i    (cpl_note_valid),
      .cpl_note_seq_i      (cpl_note_seq),
      .abort_slots_o       (abort_slots),
      .abort_hit_valid_i   (abort_hit_valid),
      .abort_hit_i         (abort_hit),
      .rb_valid_i          (ctl_rb_valid),
      .rb_ready_o          (ctl_rb_ready),
      .rb_req_i            (ctl_rb_req),
      .rb_rsp_valid_o      (ctl_rb_rsp_valid),
      .rb_rsp_o            (ctl_rb_rsp),
      .evt_enabled_o       (evt_enabled),
      .evt_reset_quiet_o   (evt_reset_quiet),
      .evt_shutdown_quiet_o(evt_shutdown_quiet),
      .evt_abort_done_o    (evt_abort_done)
  );

  // The instance is idle when nothing is in flight apart from parked
  // completions and tags firmware holds for asynchronous events.
  assign inst_idle = sqf_idle && cmd_idle && prp_idle && dma_idle && hif_idle && cq_idle
      && irq_idle && (tags_inflight == parked_count + held_count);

  assign bus_wake = s_axil_awvalid_i | s_axil_arvalid_i | apb_psel_i | regs_busy | ctl_busy;

  tn_pwr u_pwr (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .test_en_i   (test_en_i),
      .pwr_cfg_i   (pwr_cfg),
      .unit_req_i  (unit_req),
      .gclk_o      (gclk),
      .inst_idle_i (inst_idle),
      .bus_wake_i  (bus_wake),
      .flr_req_i   (flr_req_i),
      .msix_en_i   (msix_en_i),
      .msix_fmask_i(msix_fmask_i),
      .qreqn_i     (qreqn_i),
      .qacceptn_o  (qacceptn_o),
      .qdeny_o     (qdeny_o),
      .qactive_o   (qactive_o),
      .aspm_idle_o (aspm_idle_o),
      .pwr_run_o   (pwr_run),
      .pwr_exit_o  (pwr_exit),
      .ram_ret_o   (ram_ret)
  );

  // A unit's clock runs while it is busy or any channel into it is valid
  assign unit_wake[U_QTAB] = ctl_clr | adm_load | db_valid | rsv_valid | fdone_valid | qop_valid
      | cqp_valid | sqh_valid | qtab_rb_valid | (grant_valid & grant_ready);
  assign unit_wake[U_ARB] = ctl_clr | (|sq_pending) | refund_valid;
  assign unit_wake[U_SQF] = ctl_clr | grant_valid | rsv_rsp_valid | sqf_rdb_valid | tag_free_valid;
  assign unit_wake[U_CMD] = ctl_clr | sqe_valid | qop_rsp_valid | prpc_valid | devt_valid
      | be_rsp_valid_i | cmd_rb_valid;
  assign unit_wake[U_PRP] = ctl_clr | prp_valid | prp_skip_valid | prp_rdb_valid;
  assign unit_wake[U_DMA] = ctl_clr | dmac_valid | dgo_valid | dma_rdb_valid | m_buf_bvalid_i
      | m_buf_rvalid_i;
  assign unit_wake[U_HIF] = ctl_clr | sqf_rd_valid | prp_rd_valid | dma_rd_valid | dma_wr_valid
      | dma_wrb_valid | cq_wr_valid | cq_wrb_valid | irq_wr_valid | irq_wrb_valid
      | m_host_rvalid_i | m_host_bvalid_i;
  assign unit_wake[U_CQ] = ctl_clr | cpl_valid | cinfo_valid | cqp_rsp_valid | sqh_rsp_valid
      | drain_valid;
  assign unit_wake[U_IRQ] = ctl_clr | ctl_flr_clr | irq_valid | irq_rb_valid;

  assign unit_req = unit_busy | unit_wake;

  // ------------------------------------------------------------------
  // Queue table and arbiter
  // ------------------------------------------------------------------
  tn_qtab u_qtab (
      .clk_i            (gclk[U_QTAB]),
      .rst_ni           (rst_n),
      .clr_i            (ctl_clr),
      .ret_i            (ram_ret),
      .busy_o           (unit_busy[U_QTAB]),
      .rdy_i            (ctl_rdy),
      .fetch_en_i       (fetch_en),
      .db_valid_i       (db_valid),
      .db_ready_o       (db_ready),
      .db_i             (db),
      .dberr_valid_o    (dberr_valid),
      .dberr_o          (dberr),
      .adm_load_i       (adm_load),
      .aqa_i            (aqa),
      .asq_i            (asq),
      .acq_i            (acq),
      .adm_load_done_o  (adm_load_done),
      .sq_pending_o     (sq_pending),
      .sq_waiting_o     (sq_waiting),
      .sq_prio_o        (sq_prio),
      .grant_set_i      (grant_valid && grant_ready),
      .grant_qid_i      (grant.qid),
      .admin_tag_avail_i(admin_tag_avail),
      .io_tag_avail_i   (io_tag_avail),
      .rsv_valid_i      (rsv_valid),
      .rsv_ready_o      (rsv_ready),
      .rsv_i            (rsv),
      .rsv_rsp_valid_o  (rsv_rsp_valid),
      .rsv_rsp_o        (rsv_rsp),
      .fdone_valid_i    (fdone_valid),
      .fdone_ready_o    (fdone_ready),
      .fdone_i          (fdone),
      .qop_valid_i      (qop_valid),
      .qop_ready_o      (qop_ready),
      .qop_i            (qop),
      .qop_rsp_valid_o  (qop_rsp_valid),
      .qop_rsp_o        (qop_rsp),
      .cqp_valid_i      (cqp_valid),
      .cqp_ready_o      (cqp_ready),
      .cqp_i            (cqp),
      .cqp_rsp_valid_o  (cqp_rsp_valid),
      .cqp_rsp_o        (cqp_rsp),
      .sqh_valid_i      (sqh_valid),
      .sqh_ready_o      (sqh_ready),
      .sqh_i            (sqh),
      .sqh_rsp_valid_o  (sqh_rsp_valid),
      .sqh_rsp_o        (sqh_rsp),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_qid_o      (drain_qid),
      .cq_parked_i      (cq_parked),
      .rb_valid_i       (qtab_rb_valid),
      .rb_ready_o       (qtab_rb_ready),
      .rb_req_i         (qtab_rb_req),
      .rb_rsp_valid_o   (qtab_rb_rsp_valid),
      .rb_rsp_o         (qtab_rb_rsp)
  );

  tn_arb u_arb (
      .clk_i         (gclk[U_ARB]),
      .rst_ni        (rst_n),
      .clr_i         (ctl_clr),
      .busy_o        (unit_busy[U_ARB]),
      .arb_cfg_i     (arb_cfg),
      .sq_pending_i  (sq_pending),
      .sq_waiting_i  (sq_waiting),
      .sq_prio_i     (sq_prio),
      .grant_valid_o (grant_valid),
      .grant_ready_i (grant_ready),
      .grant_o       (grant),
      .refund_valid_i(refund_valid),
      .refund_i      (refund)
  );

  // ------------------------------------------------------------------
  // Fetch and command handling
  // ------------------------------------------------------------------
  tn_sqf u_sqf (
      .clk_i            (gclk[U_SQF]),
      .rst_ni           (rst_n),
      .clr_i            (ctl_clr),
      .ret_i            (ram_ret),
      .busy_o           (unit_busy[U_SQF]),
      .idle_o           (sqf_idle),
      .fetch_en_i       (fetch_en),
      .grant_valid_i    (grant_valid),
      .grant_ready_o    (grant_ready),
      .grant_i          (grant),
      .rsv_valid_o      (rsv_valid),
      .rsv_ready_i      (rsv_ready),
      .rsv_o            (rsv),
      .rsv_rsp_valid_i  (rsv_rsp_valid),
      .rsv_rsp_i        (rsv_rsp),
      .fdone_valid_o    (fdone_valid),
      .fdone_ready_i    (fdone_ready),
      .fdone_o          (fdone),
      .refund_valid_o   (refund_valid),
      .refund_o         (refund),
      .admin_tag_avail_o(admin_tag_avail),
      .io_tag_avail_o   (io_tag_avail),
      .tags_inflight_o  (tags_inflight),
      .hrd_valid_o      (sqf_rd_valid),
      .hrd_ready_i      (sqf_rd_ready),
      .hrd_o            (sqf_rd),
      .hrdb_valid_i     (sqf_rdb_valid),
      .hrdb_ready_o     (sqf_rdb_ready),
      .hrdb_i           (sqf_rdb),
      .sqe_valid_o      (sqe_valid),
      .sqe_ready_i      (sqe_ready),
      .sqe_o            (sqe),
      .cinfo_valid_o    (cinfo_valid),
      .cinfo_o          (cinfo),
      .tag_free_valid_i (tag_free_valid),
      .tag_free_ready_o (tag_free_ready),
      .tag_free_i       (tag_free),
      .evt_sqe_rd_err_o (evt_sqe_rd_err)
  );

  tn_cmd u_cmd (
      .clk_i            (gclk[U_CMD]),
      .rst_ni           (rst_n),
      .clr_i            (ctl_clr),
      .flr_clr_i        (ctl_flr_clr),
      .ret_i            (ram_ret),
      .busy_o           (unit_busy[U_CMD]),
      .idle_o           (cmd_idle),
      .cc_i             (cc),
      .dispatch_en_i    (dispatch_en),
      .slot_cfg_i       (slot_cfg),
      .sqe_valid_i      (sqe_valid),
      .sqe_ready_o      (sqe_ready),
      .sqe_i            (sqe),
      .qop_valid_o      (qop_valid),
      .qop_ready_i      (qop_ready),
      .qop_o            (qop),
      .qop_rsp_valid_i  (qop_rsp_valid),
      .qop_rsp_i        (qop_rsp),
      .prp_valid_o      (prp_valid),
      .prp_ready_i      (prp_ready),
      .prp_o            (prp),
      .prpc_valid_i     (prpc_valid),
      .prpc_ready_o     (prpc_ready),
      .prpc_i           (prpc),
      .prp_skip_valid_o (prp_skip_valid),
      .prp_skip_ready_i (prp_skip_ready),
      .prp_skip_o       (prp_skip),
      .dmac_valid_o     (dmac_valid),
      .dmac_ready_i     (dmac_ready),
      .dmac_o           (dmac),
      .dgo_valid_o      (dgo_valid),
      .dgo_ready_i      (dgo_ready),
      .dgo_o            (dgo),
      .devt_valid_i     (devt_valid),
      .devt_ready_o     (devt_ready),
      .devt_i           (devt),
      .be_desc_valid_o  (be_desc_valid_o),
      .be_desc_ready_i  (be_desc_ready_i),
      .be_desc_o        (be_desc_o),
      .be_rsp_valid_i   (be_rsp_valid_i),
      .be_rsp_ready_o   (be_rsp_ready_o),
      .be_rsp_i         (be_rsp_i),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl),
      .cpl_note_valid_o (cpl_note_valid),
      .cpl_note_seq_o   (cpl_note_seq),
      .abort_slots_i    (abort_slots),
      .abort_hit_valid_o(abort_hit_valid),
      .abort_hit_o      (abort_hit),
      .cancel_valid_o   (cancel_one_valid),
      .cancel_ready_i   (cancel_one_ready),
      .cancel_o         (cancel_one),
      .held_count_o     (held_count),
      .rb_valid_i       (cmd_rb_valid),
      .rb_ready_o       (cmd_rb_ready),
      .rb_req_i         (cmd_rb_req),
      .rb_rsp_valid_o   (cmd_rb_rsp_valid),
      .rb_rsp_o         (cmd_rb_rsp),
      .evt_admin_cmd_o  (evt_admin_cmd),
      .evt_xfer_done_o  (evt_xfer_done),
      .evt_mb_refused_o (evt_mb_refused)
  );

  // ------------------------------------------------------------------
  // Data path
  // ------------------------------------------------------------------
  tn_prp u_prp (
      .clk_i       (gclk[U_PRP]),
      .rst_ni      (rst_n),
      .clr_i       (ctl_clr),
      .ret_i       (ram_ret),
      .busy_o      (unit_busy[U_PRP]),
      .idle_o      (prp_idle),
      .hrd_en_i    (hrd_en),
      .prp_valid_i (prp_valid),
      .prp_ready_o (prp_ready),
      .prp_i       (prp),
      .prpc_valid_o(prpc_valid),
      .prpc_ready_i(prpc_ready),
      .prpc_o      (prpc),
      .skip_valid_i(prp_skip_valid),
      .skip_ready_o(prp_skip_ready),
      .skip_i      (prp_skip),
      .hrd_valid_o (prp_rd_valid),
      .hrd_ready_i (prp_rd_ready),
      .hrd_o       (prp_rd),
      .hrdb_valid_i(prp_rdb_valid),
      .hrdb_ready_o(prp_rdb_ready),
      .hrdb_i      (prp_rdb)
  );

  tn_dma u_dma (
      .clk_i          (gclk[U_DMA]),
      .rst_ni         (rst_n),
      .clr_i          (ctl_clr),
      .ret_i          (ram_ret),
      .busy_o         (unit_busy[U_DMA]),
      .idle_o         (dma_idle),
      .hrd_en_i       (hrd_en),
      .move_en_i      (dispatch_en),
      .dmac_valid_i   (dmac_valid),
      .dmac_ready_o   (dmac_ready),
      .dmac_i         (dmac),
      .dgo_valid_i    (dgo_valid),
      .dgo_ready_o    (dgo_ready),
      .dgo_i          (dgo),
      .devt_valid_o   (devt_valid),
      .devt_ready_i   (devt_ready),
      .devt_o         (devt),
      .hrd_valid_o    (dma_rd_valid),
      .hrd_ready_i    (dma_rd_ready),
      .hrd_o          (dma_rd),
      .hrdb_valid_i   (dma_rdb_valid),
      .hrdb_ready_o   (dma_rdb_ready),
      .hrdb_i         (dma_rdb),
      .hwr_valid_o    (dma_wr_valid),
      .hwr_ready_i    (dma_wr_ready),
      .hwr_o          (dma_wr),
      .hwrb_valid_o   (dma_wrb_valid),
      .hwrb_ready_i   (dma_wrb_ready),
      .hwrb_o         (dma_wrb),
      .m_buf_awvalid_o(m_buf_awvalid_o),
      .m_buf_awready_i(m_buf_awready_i),
      .m_buf_awid_o   (m_buf_awid_o),
      .m_buf_awaddr_o (m_buf_awaddr_o),
      .m_buf_awlen_o  (m_buf_awlen_o),
      .m_buf_awsize_o (m_buf_awsize_o),
      .m_buf_awburst_o(m_buf_awburst_o),
      .m_buf_wvalid_o (m_buf_wvalid_o),
      .m_buf_wready_i (m_buf_wready_i),
      .m_buf_wdata_o  (m_buf_wdata_o),
      .m_buf_wstrb_o  (m_buf_wstrb_o),
      .m_buf_wlast_o  (m_buf_wlast_o),
      .m_buf_bvalid_i (m_buf_bvalid_i),
      .m_buf_bready_o (m_buf_bready_o),
      .m_buf_bid_i    (m_buf_bid_i),
      .m_buf_bresp_i  (m_buf_bresp_i),
      .m_buf_arvalid_o(m_buf_arvalid_o),
      .m_buf_arready_i(m_buf_arready_i),
      .m_buf_arid_o   (m_buf_arid_o),
      .m_buf_araddr_o (m_buf_araddr_o),
      .m_buf_arlen_o  (m_buf_arlen_o),
      .m_buf_arsize_o (m_buf_arsize_o),
      .m_buf_arburst_o(m_buf_arburst_o),
      .m_buf_rvalid_i (m_buf_rvalid_i),
      .m_buf_rready_o (m_buf_rready_o),
      .m_buf_rid_i    (m_buf_rid_i),
      .m_buf_rdata_i  (m_buf_rdata_i),
      .m_buf_rresp_i  (m_buf_rresp_i),
      .m_buf_rlast_i  (m_buf_rlast_i)
  );

  tn_hif u_hif (
      .clk_i            (gclk[U_HIF]),
      .rst_ni           (rst_n),
      .clr_i            (ctl_clr),
      .ret_i            (ram_ret),
      .busy_o           (unit_busy[U_HIF]),
      .idle_o           (hif_idle),
      .sqf_rd_valid_i   (sqf_rd_valid),
      .sqf_rd_ready_o   (sqf_rd_ready),
      .sqf_rd_i         (sqf_rd),
      .sqf_rdb_valid_o  (sqf_rdb_valid),
      .sqf_rdb_ready_i  (sqf_rdb_ready),
      .sqf_rdb_o        (sqf_rdb),
      .prp_rd_valid_i   (prp_rd_valid),
      .prp_rd_ready_o   (prp_rd_ready),
      .prp_rd_i         (prp_rd),
      .prp_rdb_valid_o  (prp_rdb_valid),
      .prp_rdb_ready_i  (prp_rdb_ready),
      .prp_rdb_o        (prp_rdb),
      .dma_rd_valid_i   (dma_rd_valid),
      .dma_rd_ready_o   (dma_rd_ready),
      .dma_rd_i         (dma_rd),
      .dma_rdb_valid_o  (dma_rdb_valid),
      .dma_rdb_ready_i  (dma_rdb_ready),
      .dma_rdb_o        (dma_rdb),
      .dma_wr_valid_i   (dma_wr_valid),
      .dma_wr_ready_o   (dma_wr_ready),
      .dma_wr_i         (dma_wr),
      .dma_wrb_valid_i  (dma_wrb_valid),
      .dma_wrb_ready_o  (dma_wrb_ready),
      .dma_wrb_i        (dma_wrb),
      .cq_wr_valid_i    (cq_wr_valid),
      .cq_wr_ready_o    (cq_wr_ready),
      .cq_wr_i          (cq_wr),
      .cq_wrb_valid_i   (cq_wrb_valid),
      .cq_wrb_ready_o   (cq_wrb_ready),
      .cq_wrb_i         (cq_wrb),
      .irq_wr_valid_i   (irq_wr_valid),
      .irq_wr_ready_o   (irq_wr_ready),
      .irq_wr_i         (irq_wr),
      .irq_wrb_valid_i  (irq_wrb_valid),
      .irq_wrb_ready_o  (irq_wrb_ready),
      .irq_wrb_i        (irq_wrb),
      .m_host_awvalid_o (m_host_awvalid_o),
      .m_host_awready_i (m_host_awready_i),
      .m_host_awid_o    (m_host_awid_o),
      .m_host_awaddr_o  (m_host_awaddr_o),
      .m_host_awlen_o   (m_host_awlen_o),
      .m_host_awsize_o  (m_host_awsize_o),
      .m_host_awburst_o (m_host_awburst_o),
      .m_host_wvalid_o  (m_host_wvalid_o),
      .m_host_wready_i  (m_host_wready_i),
      .m_host_wdata_o   (m_host_wdata_o),
      .m_host_wstrb_o   (m_host_wstrb_o),
      .m_host_wlast_o   (m_host_wlast_o),
      .m_host_bvalid_i  (m_host_bvalid_i),
      .m_host_bready_o  (m_host_bready_o),
      .m_host_bid_i     (m_host_bid_i),
      .m_host_bresp_i   (m_host_bresp_i),
      .m_host_arvalid_o (m_host_arvalid_o),
      .m_host_arready_i (m_host_arready_i),
      .m_host_arid_o    (m_host_arid_o),
      .m_host_araddr_o  (m_host_araddr_o),
      .m_host_arlen_o   (m_host_arlen_o),
      .m_host_arsize_o  (m_host_arsize_o),
      .m_host_arburst_o (m_host_arburst_o),
      .m_host_rvalid_i  (m_host_rvalid_i),
      .m_host_rready_o  (m_host_rready_o),
      .m_host_rid_i     (m_host_rid_i),
      .m_host_rdata_i   (m_host_rdata_i),
      .m_host_rresp_i   (m_host_rresp_i),
      .m_host_rlast_i   (m_host_rlast_i),
      .m_host_ruser_i   (m_host_ruser_i),
      .evt_host_wr_err_o(evt_host_wr_err),
      .evt_stray_o      (evt_stray)
  );

  // ------------------------------------------------------------------
  // Completion and interrupts
  // ------------------------------------------------------------------
  tn_cq u_cq (
      .clk_i           (gclk[U_CQ]),
      .rst_ni          (rst_n),
      .clr_i           (ctl_clr),
      .ret_i           (ram_ret),
      .busy_o          (unit_busy[U_CQ]),
      .idle_o          (cq_idle),
      .cpl_en_i        (cpl_en),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl),
      .cinfo_valid_i   (cinfo_valid),
      .cinfo_i         (cinfo),
      .cqp_valid_o     (cqp_valid),
      .cqp_ready_i     (cqp_ready),
      .cqp_o           (cqp),
      .cqp_rsp_valid_i (cqp_rsp_valid),
      .cqp_rsp_i       (cqp_rsp),
      .sqh_valid_o     (sqh_valid),
      .sqh_ready_i     (sqh_ready),
      .sqh_o           (sqh),
      .sqh_rsp_valid_i (sqh_rsp_valid),
      .sqh_rsp_i       (sqh_rsp),
      .drain_valid_i   (drain_valid),
      .drain_ready_o   (drain_ready),
      .drain_qid_i     (drain_qid),
      .cq_parked_o     (cq_parked),
      .parked_count_o  (parked_count),
      .hwr_valid_o     (cq_wr_valid),
      .hwr_ready_i     (cq_wr_ready),
      .hwr_o           (cq_wr),
      .hwrb_valid_o    (cq_wrb_valid),
      .hwrb_ready_i    (cq_wrb_ready),
      .hwrb_o          (cq_wrb),
      .tag_free_valid_o(tag_free_valid),
      .tag_free_ready_i(tag_free_ready),
      .tag_free_o      (tag_free),
      .irq_valid_o     (irq_valid),
      .irq_ready_i     (irq_ready),
      .irq_o           (irq_vec)
  );

  tn_irq u_irq (
      .clk_i         (gclk[U_IRQ]),
      .rst_ni        (rst_n),
      .clr_i         (ctl_clr),
      .flr_clr_i     (ctl_flr_clr),
      .stop_i        (reset_active),
      .ret_i         (ram_ret),
      .busy_o        (unit_busy[U_IRQ]),
      .idle_o        (irq_idle),
      .msix_en_i     (msix_en_i),
      .msix_fmask_i  (msix_fmask_i),
      .coal_cfg_i    (coal_cfg),
      .irq_valid_i   (irq_valid),
      .irq_ready_o   (irq_ready),
      .irq_i         (irq_vec),
      .hwr_valid_o   (irq_wr_valid),
      .hwr_ready_i   (irq_wr_ready),
      .hwr_o         (irq_wr),
      .hwrb_valid_o  (irq_wrb_valid),
      .hwrb_ready_i  (irq_wrb_ready),
      .hwrb_o        (irq_wrb),
      .rb_valid_i    (irq_rb_valid),
      .rb_ready_o    (irq_rb_ready),
      .rb_req_i      (irq_rb_req),
      .rb_rsp_valid_o(irq_rb_rsp_valid),
      .rb_rsp_o      (irq_rb_rsp)
  );

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  // Every unit gate is closed while ram_ret is high, so a unit never samples
  // its own ret_i high. We check retention here on the root clock and from
  // the unit ports only, because tn_irq is signed off as a netlist in which
  // its internal names need not survive.
`ifndef SYNTHESIS
  localparam logic [NUM_UNITS-1:0] IRQ_UNIT = NUM_UNITS'(1) << U_IRQ;

  logic units_idle;
  logic msix_en_seen_q;
  logic msix_fmask_seen_q;
  logic msix_moved;
  logic wake_term;
  logic register_taken;

  assign units_idle = sqf_idle && cmd_idle && prp_idle && dma_idle && hif_idle && cq_idle
      && irq_idle;

  // tn_irq compares the MSI-X pins with its own copy, so a pin that moves
  // in retention keeps its busy_o high until the wake. We hold the pins as
  // they were on entry to tell that wake from a unit left busy.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      msix_en_seen_q    <= 1'b0;
      msix_fmask_seen_q <= 1'b0;
    end else if (!ram_ret) begin
      msix_en_seen_q    <= msix_en_i;
      msix_fmask_seen_q <= msix_fmask_i;
    end
  end

  assign msix_moved = (msix_en_i != msix_en_seen_q) || (msix_fmask_i != msix_fmask_seen_q);

  assign register_taken = (qtab_rb_valid && qtab_rb_ready) || (cmd_rb_valid && cmd_rb_ready)
      || (irq_rb_valid && irq_rb_ready);

  // Units quiet in retention
  `TN_ASSERT_IMPL(UnitsIdleInRetention, ram_ret, units_idle, clk_i, rst_n)
  `TN_ASSERT_IMPL(UnitsNotBusyInRetention, ram_ret,
                  (unit_busy == '0) || ((unit_busy == IRQ_UNIT) && msix_moved), clk_i, rst_n)
  `TN_ASSERT_IMPL(NoClearInRetention, ram_ret, !ctl_clr, clk_i, rst_n)

  // No transfer into a stopped unit
  // A handshake into a stopped unit would be lost. For tn_irq these channels,
  // with its busy_o and idle_o, also cover every cause of a table RAM access.
  `TN_ASSERT_IMPL(NoRegisterAccessInRetention, ram_ret, !register_taken, clk_i, rst_n)
  `TN_ASSERT_IMPL(NoDoorbellInRetention, ram_ret, !(db_valid && db_ready), clk_i, rst_n)
  `TN_ASSERT_IMPL(NoIrqEventInRetention, ram_ret, !(irq_valid && irq_ready), clk_i, rst_n)

  // Power outputs in retention
  // Every response taken in retention is a stray, and only the wake terms of
  // qactive_o may wake the instance or end its idle time.
  assign wake_term = bus_wake || flr_req_i || msix_moved;

  `TN_ASSERT_IMPL(ActiveOnlyOnWakeInRetention, ram_ret && !wake_term, !qactive_o, clk_i, rst_n)
  `TN_ASSERT_IMPL(IdleKeptInRetention, $past(ram_ret && !wake_term && aspm_idle_o), aspm_idle_o,
                  clk_i, rst_n)

  `TN_COVER(MsixMovedInRetention, ram_ret && msix_moved, clk_i, rst_n)
`endif

endmodule
