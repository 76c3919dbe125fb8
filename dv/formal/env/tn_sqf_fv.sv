// Proof harness for tn_sqf: free grants that may be withdrawn, reserve
// replies, host reads and tag returns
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
  // Credit returns to the arbiter are not part of the tag proof
  logic refund_valid;
  grant_t refund;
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

  // Outcome of the latest read of each fetch entry, as the host gave it,
  // cleared when a reply lists the entry again
  logic [FETCH_ENTRIES-1:0] read_done_q, read_bad_q;
  fidx_t beat_fidx;

  assign beat_fidx = fidx_t'(rd_open_q[0].ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= '0;
      read_bad_q  <= '0;
    end else if (clr_i) begin
      read_done_q <= '0;
      read_bad_q  <= '0;
    end else begin
      if (rsv_rsp_valid_i) begin
        read_done_q[rsv_open_q[0].fidx] <= 1'b0;
        read_bad_q[rsv_open_q[0].fidx]  <= 1'b0;
      end
      if (beat_fire && beat_last) begin
        read_done_q[beat_fidx] <= 1'b1;
      end
      if (beat_fire && hrdb_resp_i != HRESP_OK) begin
        read_bad_q[beat_fidx] <= 1'b1;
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
      .refund_valid_o   (refund_valid),
      .refund_o         (refund),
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

  // ------------------------------------------------------------------
  // Induction invariants
  // ------------------------------------------------------------------
  // These tie the tag checker to the free lists, and the free lists to the
  // reserve accounting of the fetch table, so that the tag rules close by
  // induction. They read tn_sqf by hierarchical name, so a renamed signal
  // fails the task at elaboration. Sums are kept narrow for the solver.
  localparam int unsigned POOL_RAM = NUM_IO_TAGS;
  localparam int unsigned RD_SLOTS = FETCH_ENTRIES;

  typedef logic [5:0] num_t;
  typedef logic [7:0] owed_t;

  function automatic num_t pool_size(int unsigned p);
    return (p == 0) ? num_t'(ADMIN_TAGS) : num_t'(NUM_IO_TAGS);
  endfunction

  function automatic num_t pool_base(int unsigned p);
    return (p == 0) ? num_t'(0) : num_t'(ADMIN_TAGS);
  endfunction

  // Distance from a ring read pointer to a slot
  function automatic num_t ring_dist(num_t slot, num_t rptr, num_t size);
    return (slot >= rptr) ? slot - rptr : slot + size - rptr;
  endfunction

  // Set bits without a carry chain, which the solver handles far better
  function automatic logic at_most_one(logic [31:0] bits);
    logic seen, twice;
    seen  = 1'b0;
    twice = 1'b0;
    for (int unsigned k = 0; k < 32; k++) begin
      twice |= seen && bits[k];
      seen  |= bits[k];
    end
    return !twice;
  endfunction

  // Free list of each pool, padded to the size of the I/O pool
  num_t [1:0] pool_init, pool_wptr, pool_rptr, pool_stored, pool_heads;
  logic [1:0] pool_pending, pool_avail;
  tag_t [1:0] pool_rdata;
  tag_t [1:0][1:0] pool_head;
  tag_t [1:0][POOL_RAM-1:0] pool_word;

  always_comb begin
    pool_init = {num_t'(u_sqf.u_io_tags.init_q), num_t'(u_sqf.u_admin_tags.init_q)};
    pool_wptr = {num_t'(u_sqf.u_io_tags.wptr_q), num_t'(u_sqf.u_admin_tags.wptr_q)};
    pool_rptr = {num_t'(u_sqf.u_io_tags.rptr_q), num_t'(u_sqf.u_admin_tags.rptr_q)};
    pool_stored = {num_t'(u_sqf.u_io_tags.stored_q), num_t'(u_sqf.u_admin_tags.stored_q)};
    pool_heads = {num_t'(u_sqf.u_io_tags.head_count_q), num_t'(u_sqf.u_admin_tags.head_count_q)};
    pool_pending = {u_sqf.u_io_tags.read_pending_q, u_sqf.u_admin_tags.read_pending_q};
    pool_avail = {u_sqf.u_io_tags.avail_o, u_sqf.u_admin_tags.avail_o};
    pool_rdata = {u_sqf.u_io_tags.ram_rdata, u_sqf.u_admin_tags.ram_rdata};
    pool_head = {u_sqf.u_io_tags.head_q, u_sqf.u_admin_tags.head_q};
    pool_word = '0;
    for (int unsigned k = 0; k < ADMIN_TAGS; k++) begin
      pool_word[0][k] = u_sqf.u_admin_tags.u_ram.g_flop.mem_q[k];
    end
    for (int unsigned k = 0; k < NUM_IO_TAGS; k++) begin
      pool_word[1][k] = u_sqf.u_io_tags.u_ram.g_flop.mem_q[k];
    end
  end

  // Where each tag is: in a free list, in the SQE registers or with the checker
  function automatic logic in_range(tag_t tag, int unsigned p);
    return tag >= tag_t'(pool_base(p)) && tag < tag_t'(pool_base(p) + pool_size(p));
  endfunction

  // One bit per place a tag can be in: the checker's out or done state, the
  // two SQE registers, the counter range, the two head flops, the RAM read in
  // flight and each RAM word
  localparam int unsigned PLACES = 7 + POOL_RAM;

  logic [NUM_TAGS-1:0][PLACES-1:0] tag_where;
  logic [1:0][POOL_RAM-1:0] pool_held;
  logic [1:0] pool_shape_ok, pool_range_ok;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      pool_range_ok[p] = 1'b1;
      pool_shape_ok[p] = pool_init[p] <= pool_size(p) && pool_stored[p] <= pool_size(p)
          && pool_rptr[p] < pool_size(p) && pool_wptr[p] < pool_size(p)
          && pool_heads[p] + num_t'(pool_pending[p]) <= 5'd2
          && (pool_stored[p] == '0 || pool_heads[p] + num_t'(pool_pending[p]) == 5'd2)
          && ring_dist(pool_wptr[p], pool_rptr[p], pool_size(p))
          == ((pool_stored[p] == pool_size(p)) ? '0 : pool_stored[p])
          && u_sqf.avail_q[p] <= (TAG_W + 1)'(pool_size(p));
      for (int unsigned k = 0; k < 2; k++) begin
        if (num_t'(k) < pool_heads[p]) begin
          pool_range_ok[p] &= in_range(pool_head[p][k], p);
        end
      end
      if (pool_pending[p]) begin
        pool_range_ok[p] &= in_range(pool_rdata[p], p);
      end
      for (int unsigned k = 0; k < POOL_RAM; k++) begin
        pool_held[p][k] = num_t'(k) < pool_size(p)
            && ring_dist(num_t'(k), pool_rptr[p], pool_size(p)) < pool_stored[p];
        if (pool_held[p][k]) begin
          pool_range_ok[p] &= in_range(pool_word[p][k], p);
        end
      end
    end

    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      int unsigned p;
      p = (t < ADMIN_TAGS) ? 0 : 1;
      tag_where[t] = '0;
      tag_where[t][0] = u_life.state_q[t] != 2'd0;
      tag_where[t][1] = u_sqf.out_valid_q && u_sqf.out_q.tag == tag_t'(t);
      tag_where[t][2] = u_sqf.spare_valid_q && u_sqf.spare_q.tag == tag_t'(t);
      tag_where[t][3] = num_t'(t) - pool_base(p) >= pool_init[p];
      tag_where[t][4] = pool_heads[p] != '0 && pool_head[p][0] == tag_t'(t);
      tag_where[t][5] = pool_heads[p] == 5'd2 && pool_head[p][1] == tag_t'(t);
      tag_where[t][6] = pool_pending[p] && pool_rdata[p] == tag_t'(t);
      for (int unsigned k = 0; k < POOL_RAM; k++) begin
        tag_where[t][7+k] = pool_held[p][k] && pool_word[p][k] == tag_t'(t);
      end
    end
  end

  // Tags of the SQE registers and of the pending completion info
  function automatic logic in_pool_of(sqe_msg_t msg);
    return 32'(msg.tag) < NUM_TAGS && (msg.sqid == '0) == (32'(msg.tag) < ADMIN_TAGS);
  endfunction

  function automatic logic kept_info(sqe_msg_t msg);
    return u_life.info_q[4'(msg.tag)] && u_life.sqid_q[4'(msg.tag)] == msg.sqid
        && u_life.cid_q[4'(msg.tag)] == msg.sqe[31:16];
  endfunction

  function automatic logic info_now(sqe_msg_t msg);
    return u_sqf.cinfo_valid_q && u_sqf.cinfo_q.tag == msg.tag
        && u_sqf.cinfo_q.info.sqid == msg.sqid && u_sqf.cinfo_q.info.cid == msg.sqe[31:16];
  endfunction

  logic out_ok, spare_ok, cinfo_ok, info_ok;

  assign out_ok = !u_sqf.out_valid_q || (in_pool_of(u_sqf.out_q)
      && (kept_info(u_sqf.out_q) || info_now(u_sqf.out_q)));
  assign spare_ok = !u_sqf.spare_valid_q || (u_sqf.out_valid_q && in_pool_of(u_sqf.spare_q)
      && (kept_info(u_sqf.spare_q) || info_now(u_sqf.spare_q)));
  assign cinfo_ok = !u_sqf.cinfo_valid_q || (32'(u_sqf.cinfo_q.tag) < NUM_TAGS
      && !u_life.info_q[4'(u_sqf.cinfo_q.tag)]
      && ((u_sqf.out_valid_q && u_sqf.out_q.tag == u_sqf.cinfo_q.tag)
      || (u_sqf.spare_valid_q && u_sqf.spare_q.tag == u_sqf.cinfo_q.tag)));

  always_comb begin
    info_ok = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (u_life.info_q[t]) begin
        info_ok &= (u_sqf.out_valid_q && u_sqf.out_q.tag == tag_t'(t))
            || (u_sqf.spare_valid_q && u_sqf.spare_q.tag == tag_t'(t));
      end
    end
  end

  // Tags each fetch entry still holds from its pool's count
  owed_t [1:0] owed;
  logic table_ok;

  always_comb begin
    owed = {owed_t'(u_sqf.avail_q[1]), owed_t'(u_sqf.avail_q[0])};
    table_ok = 1'b1;
    for (int unsigned i = 0; i < FETCH_ENTRIES; i++) begin
      table_ok &= !u_sqf.listed_q[i] || u_sqf.used_q[i];
      table_ok &= !u_sqf.held_q[i] || (u_sqf.used_q[i] && u_sqf.arrived_q[i]
          && !u_sqf.error_q[i] && read_done_q[i] && !read_bad_q[i]);
      if (u_sqf.used_q[i] && !u_sqf.listed_q[i] && !u_sqf.held_q[i]) begin
        table_ok &= u_sqf.count_q[i] <= 4'(MAX_FETCH);
        owed[(u_sqf.qid_q[i] == '0)?0 : 1] += owed_t'(u_sqf.count_q[i]);
      end
      if (u_sqf.listed_q[i] || u_sqf.held_q[i]) begin
        table_ok &= u_sqf.count_q[i] != '0 && u_sqf.count_q[i] <= 4'(MAX_FETCH);
        if (u_sqf.arrived_q[i]) begin
          table_ok &= u_sqf.beat_q[i] == 4'({u_sqf.count_q[i], 1'b0}) && read_done_q[i]
              && read_bad_q[i] == u_sqf.error_q[i];
        end else begin
          table_ok &= 5'(u_sqf.beat_q[i]) < {u_sqf.count_q[i], 1'b0} && !read_done_q[i]
              && read_bad_q[i] == u_sqf.error_q[i];
          owed[(u_sqf.qid_q[i] == '0)?0 : 1] += owed_t'(u_sqf.count_q[i]);
        end
      end
      if (u_sqf.held_q[i]) begin
        owed[(u_sqf.qid_q[i] == '0)?0 : 1] += owed_t'(u_sqf.count_q[i])
            - ((u_sqf.ready_valid && u_sqf.ready_fidx == fidx_t'(i)) ? owed_t'(u_sqf.ready_index_q) : '0);
      end
    end
    if (u_sqf.row_valid_q) begin
      owed[(u_sqf.row_sqid_q == '0)?0 : 1] += 8'd1;
    end
  end

  // Every fetch entry waits in exactly one place: the reserve register, our
  // reserve queue, the read FIFO or our read queue
  // The read FIFO keeps the length and the entry index in its storage bits
  // with a reset
  localparam hrd_req_t FIFO_RESET_BITS = '{len: '1, ctx: rctx_t'({FIDX_W{1'b1}}), default: '0};

  hrd_req_t [RD_SLOTS-1:0] fifo_word;
  logic [RD_SLOTS-1:0] fifo_held;
  num_t fifo_rptr, fifo_count;
  logic [FETCH_ENTRIES-1:0][OPEN_MAX:0] rsv_where;
  logic [FETCH_ENTRIES-1:0][RD_SLOTS+OPEN_MAX-1:0] rd_where;
  logic queue_shape_ok, reads_ok, places_ok;

  // Arrived fetches waiting for read-out, each once in the ready FIFO
  logic ready_valid;
  fidx_t ready_fidx;
  fidx_t [FETCH_ENTRIES-1:0] ready_word;
  logic [FETCH_ENTRIES-1:0] ready_slot;
  num_t ready_rptr, ready_count;
  logic [FETCH_ENTRIES-1:0][FETCH_ENTRIES-1:0] ready_where;
  logic ready_ok;

  always_comb begin
    ready_rptr = num_t'(u_sqf.u_ready_fifo.rptr_q);
    ready_count = num_t'(u_sqf.u_ready_fifo.count_q);
    ready_valid = ready_count != '0;
    ready_fidx = u_sqf.u_ready_fifo.mem_reset_q[4'(ready_rptr)];
    ready_where = '0;
    ready_ok = ready_count <= num_t'(FETCH_ENTRIES)
        && 4'(u_sqf.u_ready_fifo.wptr_q) == 4'(ready_rptr + ready_count)
        && (ready_valid ? (4'(u_sqf.ready_index_q) < u_sqf.count_q[ready_fidx])
        : (u_sqf.ready_index_q == '0));
    for (int unsigned k = 0; k < FETCH_ENTRIES; k++) begin
      ready_word[k] = u_sqf.u_ready_fifo.mem_reset_q[k];
      ready_slot[k] = 4'(num_t'(k) - ready_rptr) < 4'(ready_count) || ready_count == 5'd16;
      if (ready_slot[k]) begin
        ready_where[ready_word[k]][k] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < FETCH_ENTRIES; i++) begin
      ready_ok &= at_most_one(32'(ready_where[i])) && (ready_where[i] != '0) == u_sqf.held_q[i];
    end
  end

  function automatic logic read_fits(hrd_req_t rd);
    return rd.ctx < rctx_t'(FETCH_ENTRIES)
        && {1'b0, rd.len} == {u_sqf.count_q[fidx_t'(rd.ctx)], 1'b0} - 5'd1;
  endfunction

  always_comb begin
    fifo_rptr  = num_t'(u_sqf.u_rd_fifo.rptr_q);
    fifo_count = num_t'(u_sqf.u_rd_fifo.count_q);
    for (int unsigned k = 0; k < RD_SLOTS; k++) begin
      fifo_word[k] = (u_sqf.u_rd_fifo.mem_q[k] & ~FIFO_RESET_BITS)
          | (u_sqf.u_rd_fifo.mem_reset_q[k] & FIFO_RESET_BITS);
      fifo_held[k] = 4'(num_t'(k) - fifo_rptr) < 4'(fifo_count) || fifo_count == 5'd16;
    end

    queue_shape_ok = 32'(rsv_cnt_q) <= OPEN_MAX && 32'(rd_cnt_q) <= OPEN_MAX
        && (rd_cnt_q != '0 || beat_q == '0) && fifo_count <= num_t'(RD_SLOTS)
        && 4'(u_sqf.u_rd_fifo.wptr_q) == 4'(fifo_rptr + fifo_count)
        && (!u_sqf.presented_q || fifo_count != '0);
    reads_ok = 1'b1;
    rsv_where = '0;
    rd_where  = '0;

    if (u_sqf.rsv_valid_q) begin
      rsv_where[u_sqf.rsv_q.fidx][OPEN_MAX] = 1'b1;
      reads_ok &= u_sqf.qid_q[u_sqf.rsv_q.fidx] == u_sqf.rsv_q.qid
          && u_sqf.count_q[u_sqf.rsv_q.fidx] == u_sqf.rsv_q.max_count;
    end
    for (int unsigned k = 0; k < OPEN_MAX; k++) begin
      if (k < 32'(rsv_cnt_q)) begin
        rsv_where[rsv_open_q[k].fidx][k] = 1'b1;
        reads_ok &= u_sqf.qid_q[rsv_open_q[k].fidx] == rsv_open_q[k].qid
            && u_sqf.count_q[rsv_open_q[k].fidx] == rsv_open_q[k].max_count;
      end
    end

    for (int unsigned k = 0; k < RD_SLOTS; k++) begin
      if (fifo_held[k]) begin
        rd_where[fidx_t'(fifo_word[k].ctx)][k] = 1'b1;
        reads_ok &= read_fits(fifo_word[k]) && u_sqf.beat_q[fidx_t'(fifo_word[k].ctx)] == '0;
      end
    end
    for (int unsigned k = 0; k < OPEN_MAX; k++) begin
      if (k < 32'(rd_cnt_q)) begin
        rd_where[fidx_t'(rd_open_q[k].ctx)][RD_SLOTS+k] = 1'b1;
        reads_ok &= read_fits(rd_open_q[k])
            && u_sqf.beat_q[fidx_t'(rd_open_q[k].ctx)] == ((k == 0) ? beat_q : '0);
      end
    end

    places_ok = 1'b1;
    for (int unsigned i = 0; i < FETCH_ENTRIES; i++) begin
      places_ok &= at_most_one(32'(rsv_where[i]))
          && (rsv_where[i] != '0) == (u_sqf.used_q[i] && !u_sqf.listed_q[i] && !u_sqf.held_q[i]);
      places_ok &= at_most_one(32'(rd_where[i]))
          && (rd_where[i] != '0) == (u_sqf.listed_q[i] && !u_sqf.arrived_q[i]);
    end
  end

  // The SQE at the tag stage comes from a read that fully arrived without
  // error, and that entry has no newer read out yet
  logic row_ok;

  assign row_ok = !u_sqf.row_valid_q || (read_done_q[u_sqf.row_fidx_q]
      && !read_bad_q[u_sqf.row_fidx_q]
      && !(u_sqf.listed_q[u_sqf.row_fidx_q] && !u_sqf.arrived_q[u_sqf.row_fidx_q]));

  // The same as counts, which spare the solver a pigeonhole argument
  num_t [1:0] pool_away;
  num_t waiting_rsv, waiting_rd;

  always_comb begin
    pool_away = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      pool_away[(t < ADMIN_TAGS)?0 : 1] += num_t'(|tag_where[t][2:0]);
    end
    waiting_rsv = '0;
    waiting_rd  = '0;
    for (int unsigned i = 0; i < FETCH_ENTRIES; i++) begin
      waiting_rsv += num_t'(u_sqf.used_q[i] && !u_sqf.listed_q[i] && !u_sqf.held_q[i]);
      waiting_rd  += num_t'(u_sqf.listed_q[i] && !u_sqf.arrived_q[i]);
    end
  end

  logic tags_ok, pools_ok, owed_ok, counts_ok;

  always_comb begin
    tags_ok = 1'b1;
    counts_ok = waiting_rsv == num_t'(u_sqf.rsv_valid_q) + num_t'(rsv_cnt_q)
        && waiting_rd == fifo_count + num_t'(rd_cnt_q);
    pools_ok = 1'b1;
    owed_ok = 1'b1;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      tags_ok &= tag_where[t] != '0 && at_most_one(32'(tag_where[t])) && u_life.state_q[t] != 2'd3;
    end
    for (int unsigned p = 0; p < 2; p++) begin
      pools_ok &= pool_shape_ok[p] && pool_range_ok[p];
      owed_ok &= owed[p] == owed_t'(pool_size(p) - pool_init[p] + pool_heads[p] + pool_stored[p]
          + num_t'(pool_pending[p]));
      counts_ok &= pool_size(p) == pool_size(p) - pool_init[p] + pool_heads[p] + pool_stored[p]
          + num_t'(pool_pending[p]) + pool_away[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      TagInOnePlace : assert (tags_ok);
      PoolShape : assert (pools_ok);
      PoolCoversOwed : assert (owed_ok);
      CountsAgree : assert (counts_ok);
      SendHasTag : assert (!u_sqf.row_valid_q || pool_avail[(u_sqf.row_sqid_q == '0) ? 0 : 1]);
      NoTagForFailedRead : assert (row_ok);
      ReadyMatchesHeld : assert (ready_ok);
      SendHasRoom : assert (!u_sqf.row_valid_q || !u_sqf.spare_valid_q);
      SqeRegsHaveInfo : assert (out_ok && spare_ok && cinfo_ok && info_ok);
      FetchTableShape : assert (table_ok);
      FetchQueueShape : assert (queue_shape_ok);
      FetchInOnePlace : assert (places_ok);
`ifndef TN_FV_ALL_FETCHES
      FetchInFirstFour : assert (u_sqf.used_q[FETCH_ENTRIES-1:4] == '0);
`endif
      QueuedMatchesTable : assert (reads_ok);
    end
  end

  // tn_arb withdraws a grant whose SQ leaves the pending vector
  tn_fv_hold #(
      .WIDTH   ($bits(grant_t)),
      .WITHDRAW(1'b1)
  ) u_hold_grant (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !clr_i),
      .valid_i(grant_valid_i),
      .ready_i(grant_ready),
      .data_i (grant_i)
  );

  // Withdrawn grants, for the cover run
  logic grant_waits_q, withdrawn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_waits_q <= 1'b0;
      withdrawn_q   <= 1'b0;
    end else begin
      grant_waits_q <= grant_valid_i && !grant_ready && !clr_i;
      withdrawn_q   <= withdrawn_q || (grant_waits_q && !grant_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CoverGrantWithdrawn : cover (grant_waits_q && !grant_valid_i);
      CoverSqeAfterWithdrawal : cover (withdrawn_q && sqe_valid && sqe_ready_i);
    end
  end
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
      // At most four fetches open: a grant comes only while one of the first
      // four fetch table entries is free, which keeps the induction small.
      // The bounded task lifts the limit.
`ifndef TN_FV_ALL_FETCHES
      assume (!grant_valid_i || !(&u_sqf.used_q[3:0]));
`endif
      assume (!rsv_rsp_valid_i || (rsv_cnt_q != '0 && rsv_count_i <= rsv_open_q[0].max_count));
      assume (!hrd_ready_i || rd_cnt_q < OPEN_W'(OPEN_MAX));
      assume (!hrdb_valid_i || rd_cnt_q != '0);
      assume (!clr_i || (!grant_valid_i && !tag_free_valid_i && !cpl_valid_i && rsv_cnt_q == '0
          && rd_cnt_q == '0));
    end
  end

endmodule
