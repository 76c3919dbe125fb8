// Submission fetch
//
// A grant takes a free fetch table entry and asks the SQ pipeline to reserve
// up to the granted count, clipped by the tags left in the SQ's pool. The
// reply becomes one host read of 64 bytes per entry, whose beats we keep in
// the entry's rows of the SQE buffer. Once the last beat has arrived without
// error, the entries are read out in order, take their tags and go to tn_cmd,
// and a failed read gives its tags back instead. A fetch is reported done only
// once it and every older fetch of the same SQ have fully arrived.
module tn_sqf
  import tn_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clr_i,
    input  logic ret_i,
    output logic busy_o,
    output logic idle_o,
    input  logic fetch_en_i,

    // Arbitration and reserve
    input  logic     grant_valid_i,
    output logic     grant_ready_o,
    input  grant_t   grant_i,
    output logic     rsv_valid_o,
    input  logic     rsv_ready_i,
    output rsv_req_t rsv_o,
    input  logic     rsv_rsp_valid_i,
    // The entry index is already folded into the address
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsv_rsp_t rsv_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     fdone_valid_o,
    input  logic     fdone_ready_i,
    output fdone_t   fdone_o,
    output logic     refund_valid_o,
    output grant_t   refund_o,

    // Tags
    output logic           admin_tag_avail_o,
    output logic           io_tag_avail_o,
    output logic [TAG_W:0] tags_inflight_o,

    // Host reads
    output logic      hrd_valid_o,
    input  logic      hrd_ready_i,
    output hrd_req_t  hrd_o,
    input  logic      hrdb_valid_i,
    output logic      hrdb_ready_o,
    input  hrd_beat_t hrdb_i,

    // Commands and completion info
    output logic      sqe_valid_o,
    input  logic      sqe_ready_i,
    output sqe_msg_t  sqe_o,
    output logic      cinfo_valid_o,
    output cinfo_wr_t cinfo_o,
    input  logic      tag_free_valid_i,
    output logic      tag_free_ready_o,
    input  tag_t      tag_free_i,

    output logic evt_sqe_rd_err_o
);

  `include "tn_assert.svh"

  localparam int unsigned ENTRIES = FETCH_ENTRIES;
  localparam int unsigned AVAIL_W = TAG_W + 1;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned HALF_W = DATA_W;
  localparam int unsigned SQE_DEPTH = 2;
  localparam int unsigned ROWS = ENTRIES * MAX_FETCH;
  localparam int unsigned INDEX_W = $clog2(MAX_FETCH);
  localparam int unsigned POOL_ADMIN = 0;
  localparam int unsigned POOL_IO = 1;

  typedef logic [3:0] count_t;
  typedef logic [AVAIL_W-1:0] avail_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [$clog2(ROWS)-1:0] row_t;

  // ------------------------------------------------------------------
  // Fetch table
  // ------------------------------------------------------------------
  logic [ENTRIES-1:0] used_q;
  logic [ENTRIES-1:0] listed_q;
  logic [ENTRIES-1:0] arrived_q;
  logic [ENTRIES-1:0] error_q;
  logic [ENTRIES-1:0] held_q;
  qid_t [ENTRIES-1:0] qid_q;
  qid_t [ENTRIES-1:0] cqid_q;
  // Tags reserved by the grant until the reply, then the reply count
  count_t [ENTRIES-1:0] count_q;
  count_t [ENTRIES-1:0] asked_q;
  logic [ENTRIES-1:0][BEAT_W-1:0] beat_q;
  // older_q[i][j]: entry j is an older fetch of the same SQ as entry i
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;

  avail_t [1:0] avail_q;
  logic rsv_valid_q;
  rsv_req_t rsv_q;

  function automatic logic pool_of(qid_t qid);
    return (qid == '0) ? 1'(POOL_ADMIN) : 1'(POOL_IO);
  endfunction

  // ------------------------------------------------------------------
  // Grant and reserve
  // ------------------------------------------------------------------
  logic   free_found;
  fidx_t  free_fidx;
  logic   grant_accept;
  logic   grant_pool;
  count_t grant_max;
  count_t pool_clip;

  always_comb begin
    free_found = 1'b0;
    free_fidx  = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (!used_q[i] && !free_found) begin
        free_found = 1'b1;
        free_fidx  = fidx_t'(i);
      end
    end
  end

  // With fetch stopped we still take a grant and drop it, so the arbiter
  // never waits on us. Its granted bit stays set until the controller clear.
  assign grant_ready_o = (!fetch_en_i || (free_found && !rsv_valid_q)) && !ret_i;
  assign grant_accept = grant_valid_i && grant_ready_o && fetch_en_i;
  assign grant_pool = pool_of(grant_i.qid);
  assign pool_clip = (avail_q[grant_pool] > avail_t'(MAX_FETCH)) ? count_t'(MAX_FETCH) :
      count_t'(avail_q[grant_pool]);
  assign grant_max = (grant_i.count < pool_clip) ? grant_i.count : pool_clip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= 1'b0;
    end else if (clr_i) begin
      rsv_valid_q <= 1'b0;
    end else if (grant_accept) begin
      rsv_valid_q <= 1'b1;
    end else if (rsv_ready_i) begin
      rsv_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_accept) begin
      rsv_q <= '{qid: grant_i.qid, fidx: free_fidx, max_count: grant_max};
    end
  end

  // Entries granted and not reserved, cut by the tags or by tn_qtab, go back
  // to the arbiter so that its class credits count entries fetched
  logic   refund_valid_q;
  grant_t refund_q;
  count_t unused;

  assign unused = asked_q[rsv_rsp_i.fidx] - rsv_rsp_i.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refund_valid_q <= 1'b0;
    end else if (clr_i) begin
      refund_valid_q <= 1'b0;
    end else begin
      refund_valid_q <= rsv_rsp_valid_i && (unused != '0);
    end
  end

  // The refund goes into the class credits of tn_arb, so it has a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refund_q <= '0;
    end else if (rsv_rsp_valid_i) begin
      refund_q <= '{qid: rsv_rsp_i.qid, count: unused};
    end
  end

  assign refund_valid_o = refund_valid_q;
  assign refund_o = refund_q;

  assign rsv_valid_o = rsv_valid_q;
  assign rsv_o = rsv_q;

  // ------------------------------------------------------------------
  // Reserve reply and read requests
  // ------------------------------------------------------------------
  fidx_t rsp_fidx;
  logic rsp_keep;
  logic rsp_release;
  hrd_req_t rd_push;
  logic rd_in_ready;
  logic [$clog2(ENTRIES + 1)-1:0] rd_count;
  logic rd_out_valid;
  hrd_req_t rd_out;
  logic rd_pop;
  logic rd_drop;
  logic presented_q;
  fidx_t drop_fidx;

  assign rsp_fidx = rsv_rsp_i.fidx;

  // A fetch that reserved nothing, or whose reply finds fetch stopped, ends here
  assign rsp_keep = rsv_rsp_valid_i && (rsv_rsp_i.count != '0) && fetch_en_i;
  assign rsp_release = rsv_rsp_valid_i && !rsp_keep;

  assign rd_push = '{
          addr: rsv_rsp_i.addr,
          len: blen_t'({rsv_rsp_i.count, 1'b0} - 5'd1),
          ctx: rctx_t'(rsp_fidx)
      };

  // The length goes into the read credits of tn_hif and the entry index into
  // our own table and pool counts, so their storage has a reset
  localparam hrd_req_t READ_RESET_MASK = '{len: '1, ctx: rctx_t'({FIDX_W{1'b1}}), default: '0};

  tn_fifo #(
      .WIDTH     ($bits(hrd_req_t)),
      .DEPTH     (ENTRIES),
      .RESET_MASK(READ_RESET_MASK)
  ) u_rd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (rsp_keep),
      .in_ready_o (rd_in_ready),
      .in_data_i  (rd_push),
      .out_valid_o(rd_out_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_out),
      .count_o    (rd_count)
  );

  // A read already shown to tn_hif stays up when fetch stops; the reads
  // behind it are dropped with their fetches.
  assign hrd_valid_o = rd_out_valid && (fetch_en_i || presented_q);
  assign hrd_o = rd_out;
  assign rd_drop = rd_out_valid && !fetch_en_i && !presented_q;
  assign rd_pop = (hrd_valid_o && hrd_ready_i) || rd_drop;
  assign drop_fidx = fidx_t'(rd_out.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
    end else if (clr_i) begin
      presented_q <= 1'b0;
    end else begin
      presented_q <= hrd_valid_o && !hrd_ready_i;
    end
  end

  // ------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------
  // Each fetch entry owns eight SQE rows, with the first halves in one RAM
  // and the second halves in the other, so a whole SQE reads out at once.
  logic  beat_accept;
  fidx_t beat_fidx;
  logic  beat_odd;
  logic  beat_bad;
  logic  beat_failed;
  row_t  beat_row;
  logic  read_good;
  logic  read_failed;
  logic  err_pulse_q;

  assign hrdb_ready_o = !ret_i;
  assign beat_accept = hrdb_valid_i && hrdb_ready_o;
  assign beat_fidx = fidx_t'(hrdb_i.ctx);
  assign beat_odd = beat_q[beat_fidx][0];
  assign beat_bad = (hrdb_i.resp != HRESP_OK);
  assign beat_failed = beat_bad || error_q[beat_fidx];
  assign beat_row = {beat_fidx, index_t'(beat_q[beat_fidx] >> 1)};
  assign read_good = beat_accept && hrdb_i.last && !beat_failed;
  assign read_failed = beat_accept && hrdb_i.last && beat_failed;

  logic row_read;
  row_t row_addr;
  data_t low_rdata, high_rdata;

  tn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(HALF_W)
  ) u_low_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (beat_accept && !beat_odd),
      .waddr_i(beat_row),
      .wdata_i(hrdb_i.data),
      .re_i   (row_read),
      .raddr_i(row_addr),
      .rdata_o(low_rdata)
  );

  tn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(HALF_W)
  ) u_high_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ret_i  (ret_i),
      .we_i   (beat_accept && beat_odd),
      .waddr_i(beat_row),
      .wdata_i(hrdb_i.data),
      .re_i   (row_read),
      .raddr_i(row_addr),
      .rdata_o(high_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pulse_q <= 1'b0;
    end else if (clr_i) begin
      err_pulse_q <= 1'b0;
    end else begin
      err_pulse_q <= beat_accept && beat_bad && !error_q[beat_fidx];
    end
  end

  assign evt_sqe_rd_err_o = err_pulse_q;

  // ------------------------------------------------------------------
  // Read-out of arrived fetches
  // ------------------------------------------------------------------
  // Fetches whose last beat arrived without error wait here in arrival
  // order. The head is read out one row at a time and popped with its last
  // row.
  logic ready_room;
  logic ready_valid;
  fidx_t ready_fidx;
  logic [$clog2(ENTRIES + 1)-1:0] ready_count;
  index_t ready_index_q;
  logic row_room;
  logic row_last;
  logic row_done;
  logic row_valid_q;
  fidx_t row_fidx_q;
  qid_t row_sqid_q, row_cqid_q;
  logic [1:0] sqe_count;

  // Every bit is control, so all of them have a reset
  tn_fifo #(
      .WIDTH     (FIDX_W),
      .DEPTH     (ENTRIES),
      .RESET_MASK('1)
  ) u_ready_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (read_good),
      .in_ready_o (ready_room),
      .in_data_i  (beat_fidx),
      .out_valid_o(ready_valid),
      .out_ready_i(row_done),
      .out_data_o (ready_fidx),
      .count_o    (ready_count)
  );

  // Room is judged on registers alone, which keeps tn_cmd's ready out of the
  // RAM read enable. It costs a row every third cycle while tn_cmd takes
  // every SQE, and beats fill rows no faster than one SQE every two cycles.
  assign row_room = (32'(sqe_count) + 32'(row_valid_q)) < SQE_DEPTH;
  assign row_read = ready_valid && row_room;
  assign row_last = (ready_index_q == index_t'(count_q[ready_fidx] - 1'b1));
  assign row_done = row_read && row_last;
  assign row_addr = {ready_fidx, ready_index_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_index_q <= '0;
      row_valid_q   <= 1'b0;
    end else if (clr_i) begin
      ready_index_q <= '0;
      row_valid_q   <= 1'b0;
    end else begin
      if (row_done) begin
        ready_index_q <= '0;
      end else if (row_read) begin
        ready_index_q <= ready_index_q + 1'b1;
      end
      row_valid_q <= row_read;
    end
  end

  // The SQID picks the tag pool to pop, so it has a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sqid_q <= '0;
    end else if (row_read) begin
      row_sqid_q <= qid_q[ready_fidx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_read) begin
      row_fidx_q <= ready_fidx;
      row_cqid_q <= cqid_q[ready_fidx];
    end
  end

  // ------------------------------------------------------------------
  // Tags and SQE hand-off
  // ------------------------------------------------------------------
  logic row_pool;
  logic [1:0] pool_avail;
  tag_t [1:0] pool_tag;
  logic [1:0] pool_pop, pool_push, pool_busy;
  tag_t send_tag;
  sqe_t send_sqe;
  seq_t seq_q;
  sqe_msg_t sqe_push;
  logic cinfo_valid_q;
  cinfo_wr_t cinfo_q;
  logic [TAG_W:0] inflight_q;
  logic free_pool;

  assign row_pool = pool_of(row_sqid_q);
  assign send_tag = pool_tag[row_pool];
  assign send_sqe = {high_rdata, low_rdata};

  assign free_pool = (32'(tag_free_i) < ADMIN_TAGS) ? 1'(POOL_ADMIN) : 1'(POOL_IO);
  assign tag_free_ready_o = !ret_i;

  always_comb begin
    pool_pop = '0;
    pool_push = '0;
    pool_pop[row_pool] = row_valid_q;
    pool_push[free_pool] = tag_free_valid_i && tag_free_ready_o;
  end

  tn_sqf_tags #(
      .BASE (0),
      .COUNT(ADMIN_TAGS)
  ) u_admin_tags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .ret_i     (ret_i),
      .avail_o   (pool_avail[POOL_ADMIN]),
      .pop_i     (pool_pop[POOL_ADMIN]),
      .tag_o     (pool_tag[POOL_ADMIN]),
      .push_i    (pool_push[POOL_ADMIN]),
      .push_tag_i(tag_free_i),
      .busy_o    (pool_busy[POOL_ADMIN])
  );

  tn_sqf_tags #(
      .BASE (ADMIN_TAGS),
      .COUNT(NUM_IO_TAGS)
  ) u_io_tags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .ret_i     (ret_i),
      .avail_o   (pool_avail[POOL_IO]),
      .pop_i     (pool_pop[POOL_IO]),
      .tag_o     (pool_tag[POOL_IO]),
      .push_i    (pool_push[POOL_IO]),
      .push_tag_i(tag_free_i),
      .busy_o    (pool_busy[POOL_IO])
  );

  assign sqe_push = '{tag: send_tag, sqid: row_sqid_q, seq: seq_q, sqe: send_sqe};

  // tn_cmd takes the entry straight from a register, because it fans out to
  // decode and to every row of the context RAM. An entry that arrives while
  // that register waits goes to a spare one behind it.
  logic out_valid_q, spare_valid_q;
  sqe_msg_t out_q, spare_q;
  logic out_load;
  logic sqe_pop;

  assign sqe_pop   = out_valid_q && sqe_ready_i;
  assign out_load  = !out_valid_q || sqe_pop;
  assign sqe_count = 2'(out_valid_q) + 2'(spare_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (clr_i) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q   <= spare_valid_q || row_valid_q;
      spare_valid_q <= spare_valid_q && row_valid_q;
    end else if (row_valid_q) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= spare_valid_q ? spare_q : sqe_push;
    end
    if (row_valid_q && !out_load) begin
      spare_q <= sqe_push;
    end
  end

  assign sqe_valid_o = out_valid_q;
  assign sqe_o = out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q         <= '0;
      cinfo_valid_q <= 1'b0;
      inflight_q    <= '0;
    end else if (clr_i) begin
      seq_q         <= '0;
      cinfo_valid_q <= 1'b0;
      inflight_q    <= '0;
    end else begin
      if (row_valid_q) begin
        seq_q <= seq_q + 1'b1;
      end
      cinfo_valid_q <= row_valid_q;
      inflight_q <= inflight_q + (TAG_W + 1)'(row_valid_q) - (TAG_W + 1)'(|pool_push);
    end
  end

  // CID is SQE dword 0 bits 31:16
  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      cinfo_q <= '{
          tag: send_tag,
          info: '{sqid: row_sqid_q, cqid: row_cqid_q, cid: low_rdata[31:16], seq: seq_q}
      };
    end
  end

  assign cinfo_valid_o = cinfo_valid_q;
  assign cinfo_o = cinfo_q;
  assign tags_inflight_o = inflight_q;

  // ------------------------------------------------------------------
  // Fetch done, per SQ in age order
  // ------------------------------------------------------------------
  logic [ENTRIES-1:0] done_ready;
  logic done_found;
  fidx_t done_fidx;
  logic done_load;
  logic fdone_valid_q;
  fdone_t fdone_q;

  always_comb begin
    done_found = 1'b0;
    done_fidx  = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      done_ready[i] = listed_q[i] && arrived_q[i] && (older_q[i] == '0);
      if (done_ready[i] && !done_found) begin
        done_found = 1'b1;
        done_fidx  = fidx_t'(i);
      end
    end
  end

  assign done_load = done_found && (!fdone_valid_q || fdone_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fdone_valid_q <= 1'b0;
    end else if (clr_i) begin
      fdone_valid_q <= 1'b0;
    end else if (done_load) begin
      fdone_valid_q <= 1'b1;
    end else if (fdone_ready_i) begin
      fdone_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_load) begin
      fdone_q <= '{qid: qid_q[done_fidx], count: count_q[done_fidx]};
    end
  end

  assign fdone_valid_o = fdone_valid_q;
  assign fdone_o = fdone_q;

  // ------------------------------------------------------------------
  // Fetch table and pool accounting
  // ------------------------------------------------------------------
  logic [ENTRIES-1:0] retire;
  logic [ENTRIES-1:0] handed;
  logic [ENTRIES-1:0] free;
  avail_t [1:0] avail_add, avail_sub;
  count_t rsp_refund;

  assign rsp_refund = rsp_keep ? count_q[rsp_fidx] - rsv_rsp_i.count : count_q[rsp_fidx];

  always_comb begin
    retire = '0;
    if (done_load) begin
      retire[done_fidx] = 1'b1;
    end
    if (rsp_release) begin
      retire[rsp_fidx] = 1'b1;
    end
    if (rd_drop) begin
      retire[drop_fidx] = 1'b1;
    end
  end

  // An entry leaves its SQ's age order with its fdone, but stays in use
  // until its rows have been read out, so a new read cannot overwrite them.
  always_comb begin
    handed = '0;
    if (row_done) begin
      handed[ready_fidx] = 1'b1;
    end
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      free[i] = (retire[i] || handed[i]) && (retire[i] || !listed_q[i])
          && (handed[i] || !held_q[i]);
    end
  end

  // Tags come out of a pool's count when reserved, and go back when the
  // reserve returns fewer, a read fails or is dropped, or a tag is freed. A
  // tag handed to an SQE leaves the count unchanged.
  always_comb begin
    avail_add = '0;
    avail_sub = '0;
    if (grant_accept) begin
      avail_sub[grant_pool] = avail_t'(grant_max);
    end
    if (rsv_rsp_valid_i) begin
      avail_add[pool_of(qid_q[rsp_fidx])] += avail_t'(rsp_refund);
    end
    if (rd_drop) begin
      avail_add[pool_of(qid_q[drop_fidx])] += avail_t'(count_q[drop_fidx]);
    end
    if (read_failed) begin
      avail_add[pool_of(qid_q[beat_fidx])] += avail_t'(count_q[beat_fidx]);
    end
    for (int unsigned p = 0; p < 2; p++) begin
      if (pool_push[p]) begin
        avail_add[p] += avail_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q    <= '0;
      listed_q  <= '0;
      arrived_q <= '0;
      error_q   <= '0;
      held_q    <= '0;
      older_q   <= '0;
      beat_q    <= '0;
      avail_q   <= '{avail_t'(NUM_IO_TAGS), avail_t'(ADMIN_TAGS)};
    end else if (clr_i) begin
      used_q    <= '0;
      listed_q  <= '0;
      arrived_q <= '0;
      error_q   <= '0;
      held_q    <= '0;
      older_q   <= '0;
      beat_q    <= '0;
      avail_q   <= '{avail_t'(NUM_IO_TAGS), avail_t'(ADMIN_TAGS)};
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        avail_q[p] <= avail_q[p] + avail_add[p] - avail_sub[p];
      end

      if (grant_accept) begin
        used_q[free_fidx] <= 1'b1;
      end

      if (rsp_keep) begin
        listed_q[rsp_fidx]  <= 1'b1;
        arrived_q[rsp_fidx] <= 1'b0;
        error_q[rsp_fidx]   <= 1'b0;
        beat_q[rsp_fidx]    <= '0;
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          older_q[rsp_fidx][j] <= listed_q[j] && (qid_q[j] == qid_q[rsp_fidx])
              && (fidx_t'(j) != rsp_fidx);
        end
      end

      if (beat_accept) begin
        beat_q[beat_fidx] <= beat_q[beat_fidx] + 1'b1;
        if (beat_bad) begin
          error_q[beat_fidx] <= 1'b1;
        end
        if (hrdb_i.last) begin
          arrived_q[beat_fidx] <= 1'b1;
        end
      end

      if (read_good) begin
        held_q[beat_fidx] <= 1'b1;
      end

      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (retire[i]) begin
          listed_q[i] <= 1'b0;
          for (int unsigned r = 0; r < ENTRIES; r++) begin
            older_q[r][i] <= 1'b0;
          end
        end
        if (handed[i]) begin
          held_q[i] <= 1'b0;
        end
        if (free[i]) begin
          used_q[i] <= 1'b0;
        end
      end
    end
  end

  // These fields reach the pool counts, the age order and the refund valid.
  // They have a reset because synthesis may merge the select in front of an
  // unwritten entry into the logic behind it, and a gate-level run would then
  // see the counts go unknown after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qid_q   <= '0;
      count_q <= '0;
      asked_q <= '0;
    end else begin
      if (grant_accept) begin
        qid_q[free_fidx]   <= grant_i.qid;
        count_q[free_fidx] <= grant_max;
        asked_q[free_fidx] <= grant_i.count;
      end
      if (rsp_keep) begin
        count_q[rsp_fidx] <= rsv_rsp_i.count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_keep) begin
      cqid_q[rsp_fidx] <= rsv_rsp_i.cqid;
    end
  end

  // ------------------------------------------------------------------
  // Activity
  // ------------------------------------------------------------------
  assign admin_tag_avail_o = (avail_q[POOL_ADMIN] != '0);
  assign io_tag_avail_o = (avail_q[POOL_IO] != '0);

  assign idle_o = (used_q == '0) && !rsv_valid_q && !row_valid_q && !sqe_valid_o
      && !fdone_valid_q && !cinfo_valid_q && !refund_valid_q;

  assign busy_o = rsv_valid_q || rd_out_valid || ready_valid || row_valid_q || cinfo_valid_q
      || sqe_valid_o || fdone_valid_q || done_found || (|pool_busy) || err_pulse_q || refund_valid_q;

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  `TN_ASSERT_HANDSHAKE(SqfRsvStable, rsv_valid_o, rsv_ready_i, rsv_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(SqfReadStable, hrd_valid_o, hrd_ready_i, hrd_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(SqfFdoneStable, fdone_valid_o, fdone_ready_i, fdone_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(SqfSqeStable, sqe_valid_o, sqe_ready_i, sqe_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT(
      SqfRspForReserved,
      !rsv_rsp_valid_i || (used_q[rsp_fidx] && !listed_q[rsp_fidx] && qid_q[rsp_fidx] == rsv_rsp_i.qid && rsv_rsp_i.count <= count_q[rsp_fidx]),
      clk_i, rst_ni)
  `TN_ASSERT(SqfBeatForListed, !beat_accept || (listed_q[beat_fidx] && !arrived_q[beat_fidx]),
             clk_i, rst_ni)
  `TN_ASSERT(
      SqfLastBeatCount,
      !(beat_accept && hrdb_i.last) || ({1'b0, beat_q[beat_fidx]} == {count_q[beat_fidx], 1'b0} - 5'd1),
      clk_i, rst_ni)
  `TN_ASSERT(SqfTagOnSend, !row_valid_q || pool_avail[row_pool], clk_i, rst_ni)
  `TN_ASSERT(SqfSqeRoom, !row_valid_q || !spare_valid_q, clk_i, rst_ni)
  `TN_ASSERT(SqfSpareBehindOut, !spare_valid_q || out_valid_q, clk_i, rst_ni)
  `TN_ASSERT(
      SqfAvailNoUnderflow,
      (avail_q[POOL_ADMIN] + avail_add[POOL_ADMIN] >= avail_sub[POOL_ADMIN]) && (avail_q[POOL_IO] + avail_add[POOL_IO] >= avail_sub[POOL_IO]),
      clk_i, rst_ni)
  `TN_ASSERT(SqfAdminAvailInRange, 32'(avail_q[POOL_ADMIN]) <= ADMIN_TAGS, clk_i, rst_ni)
  `TN_ASSERT(SqfIoAvailInRange, 32'(avail_q[POOL_IO]) <= NUM_IO_TAGS, clk_i, rst_ni)
  `TN_ASSERT(SqfInflightInRange, 32'(inflight_q) <= NUM_TAGS, clk_i, rst_ni)
  `TN_ASSERT(SqfReadFifoRoom, !rsp_keep || rd_in_ready, clk_i, rst_ni)
  `TN_ASSERT(SqfReadsHaveFetches, int'(rd_count) <= $countones(listed_q), clk_i, rst_ni)
  `TN_ASSERT(SqfReadyFifoRoom, !read_good || ready_room, clk_i, rst_ni)
  `TN_ASSERT(SqfHeldArrived, (held_q & ~(arrived_q & ~error_q & used_q)) == '0, clk_i, rst_ni)
  `TN_ASSERT(SqfReadyCountHeld, int'(ready_count) == $countones(held_q), clk_i, rst_ni)
  `TN_ASSERT(SqfRowsOfHeldFetch, !row_read || held_q[ready_fidx], clk_i, rst_ni)
  `TN_ASSERT(SqfRowStageHeld, !row_valid_q || (arrived_q[row_fidx_q] && !error_q[row_fidx_q]),
             clk_i, rst_ni)

endmodule
