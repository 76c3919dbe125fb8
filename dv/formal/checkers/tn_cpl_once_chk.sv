// Every completion request gives one CQE and one tag_free, at the tn_cq ports
//
// A tag moves FREE -> INFO (cinfo written) -> REQ (completion request taken)
// -> CQE (its CQE beat taken by tn_hif) -> FREE (tag_free taken). A CQE is
// tied to its tag by the SQID and CID in the entry, which the host keeps
// unique among its outstanding commands. Each successful post is kept by its
// entry address until a CQE request uses it, and the request inherits the
// post's CQ, vector and IEN, which give tn_irq its credit.
module tn_cpl_once_chk
  import tn_pkg::*;
#(
    parameter int unsigned REQ_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Only the tag of a request, the CQE's SQID and CID, and the post's
    // address, CQ, vector and IEN are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      cpl_valid_i,
    input logic      cpl_ready_i,
    input cpl_req_t  cpl_i,
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,

    input logic     cqp_rsp_valid_i,
    input cqp_rsp_t cqp_rsp_i,

    input logic      hwr_valid_i,
    input logic      hwr_ready_i,
    input hwr_req_t  hwr_i,
    input logic      hwrb_valid_i,
    input logic      hwrb_ready_i,
    input hwr_beat_t hwrb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic tag_free_valid_i,
    input logic tag_free_ready_i,
    input tag_t tag_free_i,

    input logic irq_valid_i,
    input logic irq_ready_i,
    input vec_t irq_i
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  // tn_cq passes any vector through, and only queue creation checks its
  // range, so simulation keeps a credit for every vector number. The
  // proof environment keeps its vectors below NUM_VEC.
`ifdef FORMAL
  localparam int unsigned CREDITS = NUM_VEC;
`else
  localparam int unsigned CREDITS = 1 << VEC_W;
`endif
  localparam int unsigned VIDX_W = $clog2(CREDITS);
  localparam int unsigned REQ_W = $clog2(REQ_DEPTH);
  localparam int unsigned CREDIT_W = TAG_W + 1;

  typedef enum logic [1:0] {
    TAG_FREE = 2'd0,
    TAG_INFO = 2'd1,
    TAG_REQ  = 2'd2,
    TAG_CQE  = 2'd3
  } tag_state_e;

  typedef struct packed {
    tag_state_e state;
    qid_t       sqid;
    qid_t       cqid;
    cid_t       cid;
  } tag_model_t;

  typedef struct packed {
    logic   valid;
    haddr_t addr;
    qid_t   cqid;
    vec_t   vector;
    logic   ien;
  } post_t;

  typedef struct packed {
    logic found;
    qid_t cqid;
    logic hi;
  } cqe_req_t;

  tag_model_t [NUM_TAGS-1:0] tag_q, tag_d;
  post_t [NUM_TAGS-1:0] post_q, post_d;
  cqe_req_t [REQ_DEPTH-1:0] req_q, req_d;
  logic [REQ_W:0] req_cnt_q, req_cnt_d;
  logic [CREDITS-1:0][CREDIT_W-1:0] credit_q, credit_d;

  logic cpl_fire, hwr_fire, hwrb_fire, free_fire, irq_fire;

  assign cpl_fire  = cpl_valid_i && cpl_ready_i;
  assign hwr_fire  = hwr_valid_i && hwr_ready_i;
  assign hwrb_fire = hwrb_valid_i && hwrb_ready_i;
  assign free_fire = tag_free_valid_i && tag_free_ready_i;
  assign irq_fire  = irq_valid_i && irq_ready_i;

  // Post kept for the CQE request's address
  logic [NUM_TAGS-1:0] post_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  post_t hit_post;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest free post slot
  logic [TIDX_W-1:0] free_slot;

  always_comb begin
    free_slot = '0;
    for (int unsigned p = NUM_TAGS; p > 0; p--) begin
      if (!post_q[p-1].valid) begin
        free_slot = TIDX_W'(p - 1);
      end
    end
  end

  always_comb begin
    hit_post = '0;
    for (int unsigned p = 0; p < NUM_TAGS; p++) begin
      post_hit[p] = post_q[p].valid && post_q[p].addr == hwr_i.addr;
      if (post_hit[p]) begin
        hit_post = post_q[p];
      end
    end
  end

  // CQE beat against the tags waiting for one
  /* verilator lint_off UNUSEDSIGNAL */
  logic [127:0] cqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TAGS-1:0] cqe_hit;
  tag_t cqe_tag;
  cqe_req_t req_head;

  // A tag may go back once tn_hif has taken its CQE request and before it
  // takes the beat. Its SQID, CID and CQ then wait here for the beat, since
  // tn_sqf can hand the tag out again at once.
  typedef struct packed {
    logic valid;
    qid_t sqid;
    qid_t cqid;
    cid_t cid;
  } orphan_t;

  orphan_t [REQ_DEPTH-1:0] orphan_q, orphan_d;
  logic [REQ_DEPTH-1:0] orphan_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  orphan_t hit_orphan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REQ_W-1:0] orphan_slot;

  assign req_head = req_q[0];
  assign cqe = req_head.hi ? hwrb_i.data[255:128] : hwrb_i.data[127:0];

  always_comb begin
    cqe_tag = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      cqe_hit[t] = tag_q[t].state == TAG_REQ && tag_q[t].sqid == cqe[87:80]
          && cqe[95:88] == '0 && tag_q[t].cid == cqe[111:96];
      if (cqe_hit[t]) begin
        cqe_tag = tag_t'(t);
      end
    end
    hit_orphan  = '0;
    orphan_slot = '0;
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      orphan_hit[i] = orphan_q[i].valid && orphan_q[i].sqid == cqe[87:80] && cqe[95:88] == '0
          && orphan_q[i].cid == cqe[111:96];
      if (orphan_hit[i]) begin
        hit_orphan = orphan_q[i];
      end
    end
    for (int unsigned i = REQ_DEPTH; i > 0; i--) begin
      if (!orphan_q[i-1].valid) begin
        orphan_slot = REQ_W'(i - 1);
      end
    end
  end

  // Model update
  always_comb begin
    tag_d = tag_q;
    orphan_d = orphan_q;
    post_d = post_q;
    req_d = req_q;
    req_cnt_d = req_cnt_q;
    credit_d = credit_q;

    if (cinfo_valid_i && 32'(cinfo_i.tag) < NUM_TAGS
        && tag_q[TIDX_W'(cinfo_i.tag)].state == TAG_FREE) begin
      tag_d[TIDX_W'(cinfo_i.tag)] = '{
          state: TAG_INFO,
          sqid: cinfo_i.info.sqid,
          cqid: cinfo_i.info.cqid,
          cid: cinfo_i.info.cid
      };
    end

    if (cpl_fire && 32'(cpl_i.tag) < NUM_TAGS && tag_q[TIDX_W'(cpl_i.tag)].state == TAG_INFO) begin
      tag_d[TIDX_W'(cpl_i.tag)].state = TAG_REQ;
    end

    // Successful posts, one slot each
    if (cqp_rsp_valid_i && cqp_rsp_i.ok) begin
      post_d[free_slot] = '{
          valid: 1'b1,
          addr: cqp_rsp_i.addr,
          cqid: cqp_rsp_i.cqid,
          vector: cqp_rsp_i.vector,
          ien: cqp_rsp_i.ien
      };
    end

    // CQE beat closes the oldest request
    if (hwrb_fire && req_cnt_q != '0) begin
      for (int unsigned i = 0; i < REQ_DEPTH - 1; i++) begin
        req_d[i] = req_q[i+1];
      end
      req_cnt_d = req_cnt_q - 1'b1;
      if (|cqe_hit) begin
        tag_d[TIDX_W'(cqe_tag)].state = TAG_CQE;
      end
      for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
        if (orphan_hit[i]) begin
          orphan_d[i].valid = 1'b0;
        end
      end
    end

    // CQE request uses its post and earns an interrupt credit
    if (hwr_fire) begin
      for (int unsigned p = 0; p < NUM_TAGS; p++) begin
        if (post_hit[p]) begin
          post_d[p].valid = 1'b0;
        end
      end
      if (hit_post.ien && 32'(hit_post.vector) < CREDITS) begin
        credit_d[VIDX_W'(hit_post.vector)] = credit_q[VIDX_W'(hit_post.vector)] + 1'b1;
      end
      if (req_cnt_d < (REQ_W + 1)'(REQ_DEPTH)) begin
        req_d[req_cnt_d[REQ_W-1:0]] = '{
            found: |post_hit,
            cqid: hit_post.cqid,
            hi: hwr_i.addr[4]
        };
        req_cnt_d = req_cnt_d + 1'b1;
      end
    end

    if (irq_fire && 32'(irq_i) < CREDITS && credit_q[VIDX_W'(irq_i)] != '0) begin
      credit_d[VIDX_W'(irq_i)] = credit_d[VIDX_W'(irq_i)] - 1'b1;
    end

    if (free_fire && 32'(tag_free_i) < NUM_TAGS) begin
      if (tag_d[TIDX_W'(tag_free_i)].state == TAG_REQ) begin
        orphan_d[orphan_slot] = '{
            valid: 1'b1,
            sqid: tag_q[TIDX_W'(tag_free_i)].sqid,
            cqid: tag_q[TIDX_W'(tag_free_i)].cqid,
            cid: tag_q[TIDX_W'(tag_free_i)].cid
        };
      end
      tag_d[TIDX_W'(tag_free_i)].state = TAG_FREE;
    end

    if (clr_i) begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        tag_d[t].state  = TAG_FREE;
        post_d[t].valid = 1'b0;
      end
      req_cnt_d = '0;
      credit_d  = '0;
      for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
        orphan_d[i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        tag_q[t]  <= '0;
        post_q[t] <= '0;
      end
      req_cnt_q <= '0;
      credit_q  <= '0;
      orphan_q  <= '0;
    end else begin
      orphan_q <= orphan_d;
      tag_q <= tag_d;
      post_q <= post_d;
      req_cnt_q <= req_cnt_d;
      credit_q <= credit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
  end

  // Checked facts
  logic free_ok;
  logic cqe_ok;
  logic cqe_hit_one;
  logic irq_ok;
  logic post_room;
  logic [$clog2(NUM_TAGS+1)-1:0] posts_open;
  logic [$clog2(NUM_TAGS+1)-1:0] tags_req;

  always_comb begin
    posts_open = '0;
    tags_req   = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      posts_open = posts_open + $bits(posts_open)'(post_q[t].valid);
      tags_req   = tags_req + $bits(tags_req)'(tag_q[t].state == TAG_REQ);
    end
  end

  assign free_ok = 32'(tag_free_i) < NUM_TAGS && (tag_q[TIDX_W'(tag_free_i)].state == TAG_CQE
      || (tag_q[TIDX_W'(tag_free_i)].state == TAG_REQ && req_cnt_q != '0)
      || (hwrb_fire && cqe_hit[TIDX_W'(tag_free_i)] && tag_q[TIDX_W'(tag_free_i)].state == TAG_REQ));
  logic [NUM_TAGS+REQ_DEPTH-1:0] all_hit;
  qid_t hit_cqid;

  assign all_hit = {orphan_hit, cqe_hit};
  assign hit_cqid = (|orphan_hit) ? hit_orphan.cqid : tag_q[TIDX_W'(cqe_tag)].cqid;
  assign cqe_hit_one = all_hit != '0 && (all_hit & (all_hit - 1'b1)) == '0;
  assign cqe_ok = req_cnt_q != '0 && req_head.found && cqe_hit_one && hit_cqid == req_head.cqid;
  assign irq_ok = 32'(irq_i) < CREDITS && credit_q[VIDX_W'(irq_i)] != '0;
  assign post_room = posts_open <= tags_req;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (req_cnt_q < (REQ_W + 1)'(REQ_DEPTH) || !hwr_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CqeReqFromPost : assert (!hwr_fire || |post_hit);
      CqeForWaitingTag : assert (!hwrb_fire || cqe_ok);
      TagFreeAfterCqe : assert (!free_fire || free_ok);
      IrqAfterCqe : assert (!irq_valid_i || irq_ok);
      PostsWithinRequests : assert (post_room);
      CoverCqe : cover (hwrb_fire && cqe_ok);
      CoverTagFree : cover (free_fire && free_ok);
      CoverIrq : cover (irq_fire && irq_ok);
    end
  end
`else
  CqeReqFromPost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hwr_fire |-> |post_hit);
  CqeForWaitingTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hwrb_fire |-> cqe_ok);
  TagFreeAfterCqe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_fire |-> free_ok);
  IrqAfterCqe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_valid_i |-> irq_ok);
  PostsWithinRequests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_room);
  CplCheckerRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hwr_fire |-> req_cnt_q < (REQ_W + 1)'(REQ_DEPTH) || hwrb_fire);

  CoverCqeAfterPark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hwrb_fire && cqe_ok && posts_open == '0);
`endif

endmodule
