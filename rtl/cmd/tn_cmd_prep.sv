// Dispatch preparation
//
// Takes the next good I/O command from the dispatch queue, or a firmware
// transfer, reads its SQE from the context RAM and turns it into a job for
// the chunk stage. The job's PRP request goes to tn_prp in the same cycle
// the job is queued, so tn_prp can walk lists ahead of the chunk stage.
// The context read takes two cycles. We start one only when no read is in
// flight and the word at the RAM output, if any, moves on in this cycle for
// certain, so the start depends on flops alone. A firmware window read may
// overwrite a word that is still waiting, and we then read it again.
module tn_cmd_prep
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clr_i,
    input  logic      ret_i,
    input  logic      dispatch_en_i,
    // Good I/O commands from decode
    input  logic      dq_valid_i,
    output logic      dq_ready_o,
    input  dq_ent_t   dq_i,
    // Firmware transfers
    input  logic      xr_valid_i,
    output logic      xr_ready_o,
    input  xfer_req_t xr_i,
    // Context RAM read port
    output logic      ctx_re_o,
    output tag_t      ctx_raddr_o,
    // Dispatch takes only the data pointer and range fields of the SQE
    /* verilator lint_off UNUSEDSIGNAL */
    input  sqe_t      ctx_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      ctx_gnt_i,
    input  logic      ctx_lost_i,
    // PRP requests and jobs
    output logic      prp_valid_o,
    input  logic      prp_ready_i,
    output prp_req_t  prp_o,
    output logic      job_valid_o,
    input  logic      job_ready_i,
    output job_t      job_o,
    output logic      busy_o
);

  `include "tn_assert.svh"

  localparam int unsigned JOB_DEPTH_W = $clog2(JOB_DEPTH + 1);

  logic q_valid, q_ready, q_empty;
  dq_ent_t q_head;

  logic take;
  logic take_fw;
  logic ctx_hold;
  logic retake;
  logic replay_q;
  logic lost;
  tag_t read_tag;
  logic issue_q;
  logic read_valid_q;
  logic read_fw_q;
  dq_ent_t read_cmd_q;
  xfer_req_t read_xfer_q;
  logic read_advance;

  logic job_in_ready;
  logic out_valid_q;
  logic out_needs_prp_q;
  job_t out_job_q;
  prp_req_t out_prp_q;
  logic out_advance;
  job_t job_d;
  prp_req_t prp_d;
  logic needs_prp_d;
  logic [JOB_DEPTH_W-1:0] job_count;

  // ------------------------------------------------------------------
  // Dispatch queue, one place per tag so decode never waits
  // ------------------------------------------------------------------
  tn_cmd_qram #(
      .WIDTH($bits(dq_ent_t)),
      .DEPTH(NUM_TAGS)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .ret_i      (ret_i),
      .in_valid_i (dq_valid_i),
      .in_ready_o (dq_ready_o),
      .in_data_i  (dq_i),
      .out_valid_o(q_valid),
      .out_ready_i(q_ready),
      .out_data_o (q_head),
      .empty_o    (q_empty)
  );

  // ------------------------------------------------------------------
  // Context read, firmware transfers first
  // ------------------------------------------------------------------
  assign ctx_hold = issue_q || (read_valid_q && out_valid_q);
  assign take = dispatch_en_i && ctx_gnt_i && !ctx_hold && !replay_q && (xr_valid_i || q_valid);
  assign take_fw = xr_valid_i;
  assign xr_ready_o = take && take_fw;
  assign q_ready = take && !take_fw;
  assign read_tag = read_fw_q ? read_xfer_q.tag : read_cmd_q.tag;
  assign retake = ctx_gnt_i && replay_q;
  assign ctx_re_o = take || retake;
  assign ctx_raddr_o = replay_q ? read_tag : (take_fw ? xr_i.tag : q_head.tag);

  // Waiting word overwritten by a window read
  assign lost = ctx_lost_i && read_valid_q && !read_advance;

  // The word is at the RAM output while read_valid_q is set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= 1'b0;
      read_valid_q <= 1'b0;
      replay_q     <= 1'b0;
    end else if (clr_i) begin
      issue_q      <= 1'b0;
      read_valid_q <= 1'b0;
      replay_q     <= 1'b0;
    end else begin
      issue_q <= take || retake;
      if (issue_q) begin
        read_valid_q <= 1'b1;
      end else if (read_advance || lost) begin
        read_valid_q <= 1'b0;
      end
      if (lost) begin
        replay_q <= 1'b1;
      end else if (retake) begin
        replay_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      read_fw_q   <= take_fw;
      read_cmd_q  <= q_head;
      read_xfer_q <= xr_i;
    end
  end

  // ------------------------------------------------------------------
  // Job from the SQE
  // ------------------------------------------------------------------
  logic [63:0] prp1, prp2, slba;
  logic [15:0] nlb;
  logic [ 7:0] ranges;
  logic [16:0] blocks;
  logic        sgl;

  assign prp1 = ctx_rdata_i[255:192];
  assign prp2 = ctx_rdata_i[319:256];
  assign slba = ctx_rdata_i[383:320];
  assign nlb = ctx_rdata_i[399:384];
  assign ranges = ctx_rdata_i[327:320];
  assign blocks = {1'b0, nlb} + 17'd1;

  // Decode has refused PSDT 11b, and DPTR keeps its place as SGL1
  assign sgl = (ctx_rdata_i[15:14] != '0);

  always_comb begin
    job_d = '0;
    job_d.tag = read_tag;
    job_d.kind = read_fw_q ? K_FW : read_cmd_q.kind;
    job_d.sqid = read_cmd_q.sqid;
    job_d.cid = ctx_rdata_i[31:16];
    job_d.seq = read_cmd_q.seq;
    job_d.ns = read_cmd_q.ns;
    job_d.all_ns = read_cmd_q.all_ns;
    job_d.bs4k = read_cmd_q.bs4k;
    job_d.buf_addr = read_xfer_q.addr;
    job_d.h2c = read_xfer_q.h2c;
    job_d.xfer_seq = read_xfer_q.seq;

    prp_d = '{
        tag: job_d.tag,
        prp1: prp1,
        prp2: prp2,
        offset: '0,
        length: '0,
        total: '0,
        sgl: 1'b0
    };
    needs_prp_d = 1'b1;

    case (job_d.kind)
      K_READ, K_WRITE: begin
        prp_d.sgl = sgl;
        job_d.last_chunk = read_cmd_q.bs4k ? chunk_t'(nlb) : chunk_t'(nlb >> 3);
        job_d.slba_lo = slba[15:0];
        job_d.slba_hi = slba[63:16];
        job_d.slba_hi_inc = slba[63:16] + 1'b1;
        job_d.nlb = nlb;
        job_d.fua = ctx_rdata_i[414];
        prp_d.length = read_cmd_q.bs4k ? xlen_t'(blocks) << PAGE_SHIFT : xlen_t'(blocks) << 9;
        prp_d.total = prp_d.length;
      end
      K_DSM: begin
        prp_d.sgl = sgl;
        job_d.nlb = {8'd0, ranges};
        job_d.fua = ctx_rdata_i[354];
        prp_d.length = (xlen_t'(ranges) + 1'b1) << 4;
        prp_d.total = prp_d.length;
      end
      K_FLUSH: begin
        needs_prp_d = 1'b0;
      end
      K_WZ: begin
        job_d.slba_lo = slba[15:0];
        job_d.slba_hi = slba[63:16];
        job_d.nlb = nlb;
        job_d.fua = ctx_rdata_i[414];
        needs_prp_d = 1'b0;
      end
      K_FW: begin
        prp_d.offset = read_xfer_q.offset;
        prp_d.length = xlen_t'(read_xfer_q.len);
        prp_d.total  = read_xfer_q.total;
      end
      default: ;
    endcase
  end

  // ------------------------------------------------------------------
  // Output register: job and its PRP request leave together
  // ------------------------------------------------------------------
  assign read_advance = read_valid_q && (!out_valid_q || out_advance);
  assign out_advance  = out_valid_q && job_in_ready && (!out_needs_prp_q || prp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q <= 1'b0;
    end else if (read_advance) begin
      out_valid_q <= 1'b1;
    end else if (out_advance) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_advance) begin
      out_job_q       <= job_d;
      out_prp_q       <= prp_d;
      out_needs_prp_q <= needs_prp_d;
    end
  end

  // The job queue only fills from here, so its ready cannot fall while the
  // PRP request waits.
  assign prp_valid_o = out_valid_q && out_needs_prp_q && job_in_ready;
  assign prp_o = out_prp_q;

  tn_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (out_advance),
      .in_ready_o (job_in_ready),
      .in_data_i  (out_job_q),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .out_data_o (job_o),
      .count_o    (job_count)
  );

  assign busy_o = issue_q || read_valid_q || replay_q || out_valid_q
      || (dispatch_en_i && (xr_valid_i || !q_empty));

  // Checks
  `TN_ASSERT_HANDSHAKE(PrepPrpStable, prp_valid_o, prp_ready_i, prp_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(PrepLengthInRange, prp_valid_o,
                  (prp_o.length != '0) && (prp_o.length <= xlen_t'(MAX_XFER_BYTES)), clk_i, rst_ni)
  `TN_ASSERT(PrepJobCount, 32'(job_count) <= JOB_DEPTH, clk_i, rst_ni)
  `TN_ASSERT(PrepOneRead, !(issue_q && read_valid_q), clk_i, rst_ni)
  `TN_ASSERT_IMPL(PrepReplayAlone, replay_q, !issue_q && !read_valid_q, clk_i, rst_ni)

endmodule
