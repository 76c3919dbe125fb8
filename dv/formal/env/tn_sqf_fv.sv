// Proof harness for tn_sqf: free grants, reserve replies, host reads and
// tag returns
module tn_sqf_fv
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic fetch_en_i,

    input logic   grant_valid_i,
    input grant_t grant_i,

    input logic         rsv_ready_i,
    input logic         rsv_rsp_valid_i,
    input logic   [3:0] rsv_count_i,
    input qptr_t        rsv_head_i,
    input haddr_t       rsv_addr_i,
    input qid_t         rsv_cqid_i,
    input logic         fdone_ready_i,

    input logic   hrd_ready_i,
    input logic   hrdb_valid_i,
    input data_t  hrdb_data_i,
    input hresp_e hrdb_resp_i,

    input logic sqe_ready_i,
    input logic     cpl_valid_i,
    input cpl_req_t cpl_i,
    input logic tag_free_valid_i,
    input tag_t tag_free_i
);

  localparam int unsigned OPEN_MAX = 4;
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX + 1);

  // Outputs of the unit
  logic busy, idle, grant_ready, rsv_valid, fdone_valid, admin_tag_avail, io_tag_avail;
  rsv_req_t rsv;
  fdone_t fdone;
  logic [TAG_W:0] tags_inflight;
  logic hrd_valid, hrdb_ready, sqe_valid, cinfo_valid, tag_free_ready, evt_sqe_rd_err;
  hrd_req_t hrd;
  sqe_msg_t sqe;
  cinfo_wr_t cinfo;

  // Reserve requests and host reads waiting for their answer, in order
  rsv_req_t [OPEN_MAX-1:0] rsv_open_q;
  logic [OPEN_W-1:0] rsv_cnt_q;
  hrd_req_t [OPEN_MAX-1:0] rd_open_q;
  logic [OPEN_W-1:0] rd_cnt_q;
  blen_t beat_q;

  logic rsv_fire, rd_fire, beat_fire, beat_last;
  rsv_rsp_t  rsv_rsp;
  hrd_beat_t hrdb;

  assign rsv_fire = rsv_valid && rsv_ready_i;
  assign rd_fire = hrd_valid && hrd_ready_i;
  assign beat_fire = hrdb_valid_i && hrdb_ready;
  assign beat_last = beat_q == rd_open_q[0].len;

  assign rsv_rsp = '{
          qid: rsv_open_q[0].qid,
          fidx: rsv_open_q[0].fidx,
          count: rsv_count_i,
          head: rsv_head_i,
          addr: rsv_addr_i,
          cqid: rsv_cqid_i
      };
  assign hrdb = '{data: hrdb_data_i, ctx: rd_open_q[0].ctx, last: beat_last, resp: hrdb_resp_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_cnt_q <= '0;
      rd_cnt_q <= '0;
      beat_q <= '0;
    end else if (clr_i) begin
      rsv_cnt_q <= '0;
      rd_cnt_q <= '0;
      beat_q <= '0;
    end else begin
      rsv_cnt_q <= rsv_cnt_q + OPEN_W'(rsv_fire) - OPEN_W'(rsv_rsp_valid_i);
      rd_cnt_q  <= rd_cnt_q + OPEN_W'(rd_fire) - OPEN_W'(beat_fire && beat_last);
      if (beat_fire) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsv_rsp_valid_i) begin
      for (int unsigned i = 0; i < OPEN_MAX - 1; i++) begin
        rsv_open_q[i] <= rsv_open_q[i+1];
      end
    end
    if (rsv_fire) begin
      rsv_open_q[rsv_rsp_valid_i?rsv_cnt_q-1'b1 : rsv_cnt_q] <= rsv;
    end
    if (beat_fire && beat_last) begin
      for (int unsigned i = 0; i < OPEN_MAX - 1; i++) begin
        rd_open_q[i] <= rd_open_q[i+1];
      end
    end
    if (rd_fire) begin
      rd_open_q[(beat_fire&&beat_last)?rd_cnt_q-1'b1 : rd_cnt_q] <= hrd;
    end
  end

  tn_sqf u_sqf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .ret_i            (1'b0),
      .busy_o           (busy),
      .idle_o           (idle),
      .fetch_en_i       (fetch_en_i),
      .grant_valid_i    (grant_valid_i),
      .grant_ready_o    (grant_ready),
      .grant_i          (grant_i),
      .rsv_valid_o      (rsv_valid),
      .rsv_ready_i      (rsv_ready_i),
      .rsv_o            (rsv),
      .rsv_rsp_valid_i  (rsv_rsp_valid_i),
      .rsv_rsp_i        (rsv_rsp),
      .fdone_valid_o    (fdone_valid),
      .fdone_ready_i    (fdone_ready_i),
      .fdone_o          (fdone),
      .admin_tag_avail_o(admin_tag_avail),
      .io_tag_avail_o   (io_tag_avail),
      .tags_inflight_o  (tags_inflight),
      .hrd_valid_o      (hrd_valid),
      .hrd_ready_i      (hrd_ready_i),
      .hrd_o            (hrd),
      .hrdb_valid_i     (hrdb_valid_i),
      .hrdb_ready_o     (hrdb_ready),
      .hrdb_i           (hrdb),
      .sqe_valid_o      (sqe_valid),
      .sqe_ready_i      (sqe_ready_i),
      .sqe_o            (sqe),
      .cinfo_valid_o    (cinfo_valid),
      .cinfo_o          (cinfo),
      .tag_free_valid_i (tag_free_valid_i),
      .tag_free_ready_o (tag_free_ready),
      .tag_free_i       (tag_free_i),
      .evt_sqe_rd_err_o (evt_sqe_rd_err)
  );

  // Tag channels, with the sqe and cinfo rules ours and the others assumed
  tn_tag_life_chk #(
      .SQF_OWN(1'b1),
      .CMD_OWN(1'b0),
      .CQ_OWN (1'b0)
  ) u_life (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .sqe_valid_i     (sqe_valid),
      .sqe_ready_i     (sqe_ready_i),
      .sqe_i           (sqe),
      .cinfo_valid_i   (cinfo_valid),
      .cinfo_i         (cinfo),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_ready_i     (1'b1),
      .cpl_i           (cpl_i),
      .tag_free_valid_i(tag_free_valid_i),
      .tag_free_ready_i(tag_free_ready),
      .tag_free_i      (tag_free_i)
  );

  tn_fv_hold #($bits(
      grant_t
  )) u_hold_grant (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(grant_valid_i),
      .ready_i(grant_ready),
      .data_i (grant_i)
  );
  tn_fv_hold #($bits(
      tag_t
  )) u_hold_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(tag_free_valid_i),
      .ready_i(tag_free_ready),
      .data_i (tag_free_i)
  );

  // Reset in the first cycle only
  tn_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
      assume (!grant_valid_i || (32'(grant_i.qid) < NUM_Q && grant_i.count != '0
          && grant_i.count <= 4'(MAX_FETCH)));
      assume (!rsv_ready_i || rsv_cnt_q < OPEN_W'(OPEN_MAX));
      assume (!rsv_rsp_valid_i || (rsv_cnt_q != '0 && rsv_count_i <= rsv_open_q[0].max_count));
      assume (!hrd_ready_i || rd_cnt_q < OPEN_W'(OPEN_MAX));
      assume (!hrdb_valid_i || rd_cnt_q != '0);
      assume (!clr_i || (!grant_valid_i && !tag_free_valid_i && !cpl_valid_i && rsv_cnt_q == '0
          && rd_cnt_q == '0));
    end
  end

endmodule
