// tn_cq stages against the completion checker's model of each tag
//
// The steady-path invariants of the tn_cq proof harness, in the form that holds
// everywhere. Parked completions add places we do not follow, and tags
// dropped while completions are disabled stay requested until the clear, so
// a tag is in at most one place here rather than exactly one.
module tn_cq_state_chk
  import tn_pkg::*;
#(
    parameter  int unsigned REQ_DEPTH = 8,
    localparam int unsigned INFO_W    = 2 * QID_W + CID_W,
    localparam int unsigned ATTEMPTS  = 8,
    localparam int unsigned ATTEMPT_W = 2 + TAG_W + INFO_W + $bits(status_t) + 32,
    localparam int unsigned RELEASES  = 4,
    localparam int unsigned RELEASE_W = TAG_W + QID_W + VEC_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Model of tn_cpl_once_chk, per tag and per orphaned beat
    input logic [NUM_TAGS-1:0][INFO_W+1:0] model_i,
    input logic [REQ_DEPTH-1:0][INFO_W:0] orphan_i,
    input logic [$clog2(REQ_DEPTH):0] req_count_i,

    // Completion info written by tn_sqf
    input logic      cinfo_valid_i,
    input cinfo_wr_t cinfo_i,

    // Stages of tn_cq
    input logic s1_valid_i,
    input logic s1_drain_i,
    input tag_t s1_tag_i,
    input logic [INFO_W-1:0] info_rdata_i,
    input logic [INFO_W-1:0] info_mem_i[NUM_TAGS],
    input logic s2_valid_i,
    input logic [ATTEMPT_W-1:0] s2_i,
    input logic [ATTEMPT_W-1:0] attempt_mem_i[ATTEMPTS],
    input logic [2:0] attempt_rptr_i,
    input logic [3:0] attempt_count_i,
    input logic out_valid_i,
    input logic out_req_done_i,
    input logic [127:0] out_cqe_i,
    input logic [RELEASE_W-1:0] out_release_i,
    input logic [RELEASE_W-1:0] release_mem_i[RELEASES],
    input logic [1:0] release_rptr_i,
    input logic [2:0] release_count_i,
    input logic free_done_i
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam logic [1:0] TAG_INFO = 2'd1;
  localparam logic [1:0] TAG_REQ = 2'd2;
  localparam logic [1:0] TAG_CQE = 2'd3;
  localparam logic [1:0] TRY_DRAIN = 2'd1;

  typedef struct packed {
    logic [1:0]                  kind;
    tag_t                        tag;
    logic [INFO_W-1:0]           info;
    logic [$bits(status_t)+31:0] record;
  } attempt_t;

  typedef struct packed {
    logic [1:0] state;
    qid_t       sqid;
    qid_t       cqid;
    cid_t       cid;
  } model_t;

  typedef struct packed {
    logic valid;
    qid_t sqid;
    qid_t cqid;
    cid_t cid;
  } orphan_t;

  function automatic model_t model(int unsigned t);
    return model_t'(model_i[t]);
  endfunction

  function automatic logic [INFO_W-1:0] model_info(tag_t tag);
    return model_i[TIDX_W'(tag)][INFO_W-1:0];
  endfunction

  function automatic attempt_t attempt(int unsigned k);
    return attempt_t'(attempt_mem_i[3'(attempt_rptr_i+3'(k))]);
  endfunction

  function automatic tag_t release_tag(int unsigned k);
    return release_mem_i[2'(release_rptr_i+2'(k))][RELEASE_W-1-:TAG_W];
  endfunction

  function automatic tag_t out_tag();
    return out_release_i[RELEASE_W-1-:TAG_W];
  endfunction

  // Orphaned CQE beat
  function automatic logic orphan_any();
    logic any;
    any = 1'b0;
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      any |= orphan_i[i][INFO_W];
    end
    return any;
  endfunction

  function automatic orphan_t orphan_held();
    orphan_t held;
    held = '0;
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      if (orphan_i[i][INFO_W]) begin
        held = orphan_t'(orphan_i[i]);
      end
    end
    return held;
  endfunction

  function automatic logic orphan_check();
    logic [REQ_DEPTH-1:0] valid;
    orphan_t held;
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      valid[i] = orphan_i[i][INFO_W];
    end
    held = orphan_held();
    return (valid & (valid - 1'b1)) == '0 && (valid == '0 || (out_valid_i && out_req_done_i
        && out_cqe_i[95:80] == 16'(held.sqid) && out_cqe_i[111:96] == held.cid));
  endfunction

  // Places that hold a tag: S1, S2, the attempts, the output stage and the
  // release entries. The checks walk the places rather than the tags, which
  // keeps them cheap at the full tag count.
  localparam int unsigned PLACES = 3 + ATTEMPTS + RELEASES;

  typedef enum logic [1:0] {
    PLACE_NONE  = 2'd0,
    PLACE_REQ   = 2'd1,
    PLACE_DRAIN = 2'd2,
    PLACE_CQE   = 2'd3
  } place_e;

  typedef struct packed {
    place_e            kind;
    tag_t              tag;
    logic              has_info;
    logic [INFO_W-1:0] info;
  } place_t;

  function automatic place_t stage_place(logic valid, attempt_t entry);
    place_t place;
    place = '{kind: PLACE_NONE, tag: entry.tag, has_info: valid, info: entry.info};
    if (valid) begin
      place.kind = (entry.kind == TRY_DRAIN) ? PLACE_DRAIN : PLACE_REQ;
    end
    return place;
  endfunction

  function automatic place_t place(int unsigned p);
    place_t held;
    logic owned;
    int unsigned k;
    owned = out_valid_i && !orphan_any();
    held  = '0;
    if (p == 0) begin
      held = '{
          kind: s1_valid_i ? (s1_drain_i ? PLACE_DRAIN : PLACE_REQ) : PLACE_NONE,
          tag: s1_tag_i,
          has_info: s1_valid_i,
          info: info_rdata_i
      };
    end else if (p == 1) begin
      held = stage_place(s2_valid_i, attempt_t'(s2_i));
    end else if (p == 2) begin
      held = '{kind: owned ? PLACE_REQ : PLACE_NONE, tag: out_tag(), has_info: 1'b0, info: '0};
    end else if (p < 3 + ATTEMPTS) begin
      k = p - 3;
      held = stage_place(4'(k) < attempt_count_i, attempt(k));
    end else begin
      k = p - 3 - ATTEMPTS;
      if (3'(k) < release_count_i && !(k == 0 && free_done_i)
          && !(3'(k + 1) == release_count_i && owned && out_req_done_i)) begin
        held.kind = PLACE_CQE;
      end
      held.tag = release_tag(k);
    end
    return held;
  endfunction

  function automatic logic places_check();
    logic ok;
    place_t first, second;
    logic [1:0] state;
    ok = 1'b1;
    for (int unsigned p = 0; p < PLACES; p++) begin
      first = place(p);
      state = model_i[TIDX_W'(first.tag)][INFO_W+1:INFO_W];
      if (first.kind != PLACE_NONE) begin
        ok &= 32'(first.tag) < NUM_TAGS && state == ((first.kind == PLACE_CQE) ? TAG_CQE : TAG_REQ);
      end
      for (int unsigned r = p + 1; r < PLACES; r++) begin
        second = place(r);
        if ((first.kind == PLACE_REQ && second.kind == PLACE_REQ)
            || (first.kind == PLACE_CQE && second.kind == PLACE_CQE)) begin
          ok &= first.tag != second.tag;
        end
      end
    end
    return ok;
  endfunction

  // Completion info held in the stages agrees with the model and the RAM
  function automatic logic stages_check();
    logic   ok;
    place_t held;
    model_t tag_model;
    ok = 1'b1;
    for (int unsigned p = 0; p < PLACES; p++) begin
      held = place(p);
      if (held.has_info) begin
        ok &= held.info == model_info(held.tag) &&
            info_mem_i[TIDX_W'(held.tag)] == model_info(held.tag);
      end
    end
    if (out_valid_i && !orphan_any()) begin
      tag_model = model(32'(TIDX_W'(out_tag())));
      ok &= out_cqe_i[95:80] == 16'(tag_model.sqid) && out_cqe_i[111:96] == tag_model.cid;
    end
    return ok;
  endfunction

  // A CID written for a command is not in flight on its SQ, so CIDs stay
  // unique among the commands the checker follows
  function automatic logic cid_check();
    logic ok;
    orphan_t held;
    model_t tag_model;
    ok = 1'b1;
    if (cinfo_valid_i) begin
      held = orphan_held();
      ok   = !(held.valid && held.sqid == cinfo_i.info.sqid && held.cid == cinfo_i.info.cid);
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        tag_model = model(t);
        if (tag_model.state == TAG_INFO || tag_model.state == TAG_REQ) begin
          ok &= tag_model.sqid != cinfo_i.info.sqid || tag_model.cid != cinfo_i.info.cid;
        end
      end
    end
    return ok;
  endfunction

  CqeOwedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) orphan_check());
  TagInOnePlace :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) places_check());
  StagesMatchModel :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) stages_check());
  RequestMatchesOutput :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) req_count_i == ($clog2(
      REQ_DEPTH
  ) + 1)'(out_valid_i && out_req_done_i));
  CidsUnique :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) cid_check());

endmodule
