// Command decode and checks
//
// Every fetched SQE is checked in a five-stage pipeline that accepts one
// entry a cycle: opcode, fields and namespace first, then the 64-bit LBA
// range over three stages. The last stage routes the command: a failed or
// aborted I/O command completes at once, a good Flush or Write Zeroes goes to
// the direct queue while it has room, any other good one enters the dispatch
// queue, Create I/O SQ/CQ run through tn_qtab, and other admin commands with
// PSDT 00b go to the firmware mailbox.
module tn_cmd_dec
  import tn_pkg::*;
  import tn_cmd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clr_i,
    input  logic        [            3:0] iosqes_i,
    input  logic        [            3:0] iocqes_i,
    input  ns_ent_t     [     NUM_NS-1:0] ns_i,
    // Fetched entries
    input  logic                          sqe_valid_i,
    output logic                          sqe_ready_o,
    input  sqe_msg_t                      sqe_i,
    // Abort slots still open for a hit
    input  abort_slot_t [ABORT_SLOTS-1:0] abort_slots_i,
    input  logic        [ABORT_SLOTS-1:0] abort_open_i,
    output logic                          hit_valid_o,
    input  logic                          hit_ready_i,
    output abort_hit_t                    hit_o,
    // Routes
    output logic                          dq_valid_o,
    input  logic                          dq_ready_i,
    output dq_ent_t                       dq_o,
    output logic                          direct_valid_o,
    input  logic                          direct_ready_i,
    output direct_ent_t                   direct_o,
    output logic                          mb_valid_o,
    input  logic                          mb_ready_i,
    output tag_t                          mb_tag_o,
    output logic                          qop_valid_o,
    input  logic                          qop_ready_i,
    output qop_req_t                      qop_o,
    input  logic                          qop_rsp_valid_i,
    input  status_t                       qop_rsp_i,
    output logic                          cpl_valid_o,
    input  logic                          cpl_ready_i,
    output cpl_src_t                      cpl_o,
    output logic                          busy_o
);

  `include "tn_assert.svh"

  typedef enum logic [1:0] {
    ROUTE_IO     = 2'd0,
    ROUTE_CREATE = 2'd1,
    ROUTE_MB     = 2'd2
  } route_e;

  // Fields that only the direct path sends on
  typedef struct packed {
    cid_t        cid;
    logic [63:0] slba;
    logic [15:0] nlb;
    logic        fua;
  } direct_fields_t;

  typedef struct packed {
    tag_t        tag;
    qid_t        sqid;
    seq_t        seq;
    logic [7:0]  opc;
    logic [1:0]  fuse;
    logic [1:0]  psdt;
    cid_t        cid;
    logic [31:0] nsid;
    logic [63:0] prp1;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [15:0] nlb;
    logic        fua;
  } s1_t;

  typedef struct packed {
    tag_t                   tag;
    qid_t                   sqid;
    seq_t                   seq;
    route_e                 route;
    kind_e                  kind;
    ns_t                    ns;
    logic                   all_ns;
    logic                   bs4k;
    status_t                status;
    logic                   range_check;
    logic [32:0]            lo_sum;
    logic [31:0]            slba_hi;
    logic [63:0]            size;
    logic [ABORT_SLOTS-1:0] match;
    qop_req_t               qop;
    direct_fields_t         direct;
  } s2_t;

  typedef struct packed {
    tag_t                   tag;
    qid_t                   sqid;
    seq_t                   seq;
    route_e                 route;
    kind_e                  kind;
    ns_t                    ns;
    logic                   all_ns;
    logic                   bs4k;
    status_t                status;
    logic                   range_check;
    logic [32:0]            hi_sum;
    logic                   lo_ge;
    logic [31:0]            size_hi;
    logic [ABORT_SLOTS-1:0] match;
    qop_req_t               qop;
    direct_fields_t         direct;
  } s3_t;

  typedef struct packed {
    tag_t                   tag;
    qid_t                   sqid;
    seq_t                   seq;
    route_e                 route;
    kind_e                  kind;
    ns_t                    ns;
    logic                   all_ns;
    logic                   bs4k;
    status_t                status;
    logic [ABORT_SLOTS-1:0] match;
    qop_req_t               qop;
    direct_fields_t         direct;
  } s4_t;

  localparam status_t ST_OPCODE = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_INVALID_OPCODE
  };
  localparam status_t ST_FIELD = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_INVALID_FIELD
  };
  localparam status_t ST_NS = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_INVALID_NS_FORMAT
  };
  localparam status_t ST_PRP = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_PRP_OFFSET_INVALID
  };
  localparam status_t ST_RANGE = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_LBA_OUT_OF_RANGE
  };
  localparam status_t ST_QID = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_CMD_SPEC,
      sc: SC_INVALID_QID
  };
  localparam status_t ST_CQ = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_CMD_SPEC,
      sc: SC_CQ_INVALID
  };
  localparam status_t ST_QSIZE = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_CMD_SPEC,
      sc: SC_INVALID_QSIZE
  };
  localparam status_t ST_VECTOR = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_CMD_SPEC,
      sc: SC_INVALID_VECTOR
  };

  localparam logic [3:0] IOSQES = 4'd6;
  localparam logic [3:0] IOCQES = 4'd4;

  logic advance;
  logic s1_valid_q, s2_valid_q, s3_valid_q, s4_valid_q;
  s1_t s1_q;
  s2_t s2_d, s2_q;
  s3_t s3_d, s3_q;
  s4_t s4_d, s4_q;

  // ------------------------------------------------------------------
  // Stage 1: fields
  // ------------------------------------------------------------------
  assign sqe_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= sqe_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_q.tag   <= sqe_i.tag;
      s1_q.sqid  <= sqe_i.sqid;
      s1_q.seq   <= sqe_i.seq;
      s1_q.opc   <= sqe_i.sqe[7:0];
      s1_q.fuse  <= sqe_i.sqe[9:8];
      s1_q.psdt  <= sqe_i.sqe[15:14];
      s1_q.cid   <= sqe_i.sqe[31:16];
      s1_q.nsid  <= sqe_i.sqe[63:32];
      s1_q.prp1  <= sqe_i.sqe[255:192];
      s1_q.cdw10 <= sqe_i.sqe[351:320];
      s1_q.cdw11 <= sqe_i.sqe[383:352];
      s1_q.nlb   <= sqe_i.sqe[399:384];
      s1_q.fua   <= sqe_i.sqe[414];
      s2_q       <= s2_d;
      s3_q       <= s3_d;
      s4_q       <= s4_d;
    end
  end

  // ------------------------------------------------------------------
  // Stage 2: opcode, namespace, field and queue checks
  // ------------------------------------------------------------------
  logic admin;
  logic opcode_ok;
  kind_e kind;
  logic nsid_in_range;
  ns_t ns_index;
  ns_ent_t ns;
  logic all_ns;
  logic ns_ok;
  logic field_bad;
  logic admin_psdt_bad;
  logic mdts_bad;
  logic prp_bad;
  status_t io_status;
  logic [15:0] qid, qsize, cq_field;
  logic create_sq, create_cq;
  status_t create_status;
  logic [ABORT_SLOTS-1:0] match;

  assign admin = (s1_q.sqid == '0);

  always_comb begin
    opcode_ok = 1'b1;
    kind = K_READ;
    case (io_opc_e'(s1_q.opc))
      OPC_IO_FLUSH:        kind = K_FLUSH;
      OPC_IO_WRITE:        kind = K_WRITE;
      OPC_IO_READ:         kind = K_READ;
      OPC_IO_WRITE_ZEROES: kind = K_WZ;
      OPC_IO_DSM:          kind = K_DSM;
      default:             opcode_ok = 1'b0;
    endcase
  end

  assign nsid_in_range = (s1_q.nsid != '0) && (s1_q.nsid <= NUM_NS);
  assign ns_index = ns_t'(s1_q.nsid[NS_W-1:0] - 1'b1);
  assign ns = ns_i[ns_index];
  assign all_ns = (kind == K_FLUSH) && (s1_q.nsid == '1);
  assign ns_ok = all_ns || (nsid_in_range && ns.active);
  // PSDT 01b and 10b select an SGL on Read, Write and DSM, and Flush and
  // Write Zeroes ignore them. Admin commands take PRPs only.
  assign field_bad = (s1_q.fuse != '0) || (s1_q.psdt == 2'b11);
  assign admin_psdt_bad = (s1_q.psdt != '0);
  assign mdts_bad = ((kind == K_READ) || (kind == K_WRITE))
      && (ns.bs4k ? (s1_q.nlb[15:MDTS] != '0) : (s1_q.nlb[15:MDTS+3] != '0));
  assign prp_bad = ((kind == K_READ) || (kind == K_WRITE) || (kind == K_DSM))
      && (s1_q.psdt == '0) && (s1_q.prp1[1:0] != '0);

  always_comb begin
    io_status = STATUS_OK;
    if (!opcode_ok) begin
      io_status = ST_OPCODE;
    end else if (field_bad) begin
      io_status = ST_FIELD;
    end else if (!ns_ok) begin
      io_status = ST_NS;
    end else if (mdts_bad) begin
      io_status = ST_FIELD;
    end else if (prp_bad) begin
      io_status = ST_PRP;
    end
  end

  // Queue creation. CAP.MQES is 0xFFFF, so no 16-bit QSIZE is above it.
  assign create_sq = admin && (s1_q.opc == OPC_ADM_CREATE_SQ);
  assign create_cq = admin && (s1_q.opc == OPC_ADM_CREATE_CQ);
  assign qid = s1_q.cdw10[15:0];
  assign qsize = s1_q.cdw10[31:16];
  assign cq_field = s1_q.cdw11[31:16];

  always_comb begin
    create_status = STATUS_OK;
    if (admin_psdt_bad || (s1_q.fuse != '0)) begin
      create_status = ST_FIELD;
    end else if ((qid == '0) || (32'(qid) >= NUM_Q)) begin
      create_status = ST_QID;
    end else if (create_sq && ((cq_field == '0) || (32'(cq_field) >= NUM_Q))) begin
      create_status = ST_CQ;
    end else if ((qsize == '0) || (create_sq && (iosqes_i != IOSQES))
        || (create_cq && (iocqes_i != IOCQES))) begin
      create_status = ST_QSIZE;
    end else if (!s1_q.cdw11[0] || (s1_q.prp1[PAGE_SHIFT-1:0] != '0)) begin
      create_status = ST_FIELD;
    end else if (create_cq && (32'(cq_field) >= NUM_VEC)) begin
      create_status = ST_VECTOR;
    end
  end

  // Only I/O commands fetched before the slot was armed can match
  assign match = abort_match(
      abort_slots_i, abort_open_i, s1_q.sqid, s1_q.cid, s1_q.seq
  ) & {ABORT_SLOTS{!admin}};

  always_comb begin
    s2_d.tag = s1_q.tag;
    s2_d.sqid = s1_q.sqid;
    s2_d.seq = s1_q.seq;
    s2_d.route = !admin ? ROUTE_IO : ((create_sq || create_cq) ? ROUTE_CREATE : ROUTE_MB);
    s2_d.kind = kind;
    s2_d.ns = all_ns ? '0 : ns_index;
    s2_d.all_ns = all_ns;
    s2_d.bs4k = ns.bs4k;
    s2_d.status = io_status;
    if (create_sq || create_cq) begin
      s2_d.status = create_status;
    end else if (admin) begin
      s2_d.status = admin_psdt_bad ? ST_FIELD : STATUS_OK;
    end
    s2_d.range_check = !admin && ((kind == K_READ) || (kind == K_WRITE) || (kind == K_WZ));
    s2_d.lo_sum = {1'b0, s1_q.cdw10} + {17'd0, s1_q.nlb};
    s2_d.slba_hi = s1_q.cdw11;
    s2_d.size = ns.size;
    s2_d.match = match;
    s2_d.qop.op = create_sq ? QOP_CREATE_SQ : QOP_CREATE_CQ;
    s2_d.qop.qid = qid_t'(qid);
    s2_d.qop.base = s1_q.prp1;
    s2_d.qop.size = qsize;
    s2_d.qop.cqid = qid_t'(cq_field);
    s2_d.qop.vector = vec_t'(cq_field);
    s2_d.qop.ien = create_cq && s1_q.cdw11[1];
    s2_d.qop.prio = prio_e'(s1_q.cdw11[2:1]);
    s2_d.direct = '{
        cid: s1_q.cid,
        slba: {s1_q.cdw11, s1_q.cdw10},
        nlb: s1_q.nlb,
        fua: s1_q.fua
    };
  end

  // ------------------------------------------------------------------
  // Stage 3: upper LBA half and lower compare
  // ------------------------------------------------------------------
  always_comb begin
    s3_d.tag = s2_q.tag;
    s3_d.sqid = s2_q.sqid;
    s3_d.seq = s2_q.seq;
    s3_d.route = s2_q.route;
    s3_d.kind = s2_q.kind;
    s3_d.ns = s2_q.ns;
    s3_d.all_ns = s2_q.all_ns;
    s3_d.bs4k = s2_q.bs4k;
    s3_d.status = s2_q.status;
    s3_d.range_check = s2_q.range_check;
    s3_d.hi_sum = {1'b0, s2_q.slba_hi} + {32'd0, s2_q.lo_sum[32]};
    s3_d.lo_ge = (s2_q.lo_sum[31:0] >= s2_q.size[31:0]);
    s3_d.size_hi = s2_q.size[63:32];
    s3_d.match = s2_q.match;
    s3_d.qop = s2_q.qop;
    s3_d.direct = s2_q.direct;
  end

  // ------------------------------------------------------------------
  // Stage 4: upper LBA compare
  // ------------------------------------------------------------------
  logic out_of_range;

  // SLBA + NLB must stay below the namespace size
  assign out_of_range = s3_q.range_check && ((s3_q.hi_sum > {1'b0, s3_q.size_hi})
      || ((s3_q.hi_sum == {1'b0, s3_q.size_hi}) && s3_q.lo_ge));

  always_comb begin
    s4_d.tag = s3_q.tag;
    s4_d.sqid = s3_q.sqid;
    s4_d.seq = s3_q.seq;
    s4_d.route = s3_q.route;
    s4_d.kind = s3_q.kind;
    s4_d.ns = s3_q.ns;
    s4_d.all_ns = s3_q.all_ns;
    s4_d.bs4k = s3_q.bs4k;
    s4_d.status = (status_is_ok(s3_q.status) && out_of_range) ? ST_RANGE : s3_q.status;
    s4_d.match = s3_q.match;
    s4_d.qop = s3_q.qop;
    s4_d.direct = s3_q.direct;
  end

  // ------------------------------------------------------------------
  // Stage 5: routing
  // ------------------------------------------------------------------
  logic aborted;
  logic [ABORT_SLOTS-1:0] hit_vec;
  status_t final_status;
  logic to_cpl;
  logic qop_sent_q, qop_done_q;
  status_t qop_status_q;
  logic hit_sent_q;
  logic good_io;
  logic no_data;
  logic direct_pick;
  logic dq_waits_q;
  logic fire;

  // The match was taken two cycles ago and is not qualified again here, so
  // the route and the status stay fixed while the output waits.
  assign hit_vec = s4_q.match;
  assign aborted = (s4_q.route == ROUTE_IO) && (hit_vec != '0);

  always_comb begin
    final_status = s4_q.status;
    if (aborted) begin
      final_status = ST_ABORT;
    end
  end

  // An admin command for the mailbox with PSDT set completes here instead
  assign to_cpl = (s4_q.route == ROUTE_IO) ? !status_is_ok(
      final_status
  ) : (!status_is_ok(
      s4_q.status
  ) || ((s4_q.route == ROUTE_CREATE) && qop_done_q));

  // tn_ctl must see the hit before the completion note of the same command,
  // or the slot's count could close it as not aborted first.
  assign cpl_valid_o = s4_valid_q && to_cpl && (!aborted || hit_sent_q);
  assign cpl_o = '{
          cpl: '{
              tag: s4_q.tag,
              status: ((s4_q.route == ROUTE_CREATE) && qop_done_q) ? qop_status_q : final_status,
              dw0: '0
          },
          io: (s4_q.route == ROUTE_IO),
          seq: s4_q.seq
      };

  // A Flush or Write Zeroes that finds the direct queue full takes the
  // dispatch queue, so decode never waits. Once offered there it stays, to
  // keep the dq handshake stable.
  assign good_io = s4_valid_q && (s4_q.route == ROUTE_IO) && status_is_ok(final_status);
  assign no_data = (s4_q.kind == K_FLUSH) || (s4_q.kind == K_WZ);
  assign direct_pick = no_data && direct_ready_i && !dq_waits_q;
  assign dq_valid_o = good_io && !direct_pick;
  assign dq_o = '{
          tag: s4_q.tag,
          kind: s4_q.kind,
          ns: s4_q.ns,
          all_ns: s4_q.all_ns,
          bs4k: s4_q.bs4k,
          sqid: s4_q.sqid,
          seq: s4_q.seq
      };

  assign direct_valid_o = good_io && direct_pick;
  assign direct_o = '{
          tag: s4_q.tag,
          kind: s4_q.kind,
          ns: s4_q.ns,
          all_ns: s4_q.all_ns,
          sqid: s4_q.sqid,
          cid: s4_q.direct.cid,
          seq: s4_q.seq,
          slba: s4_q.direct.slba,
          nlb: s4_q.direct.nlb,
          fua: s4_q.direct.fua
      };

  assign mb_valid_o = s4_valid_q && (s4_q.route == ROUTE_MB) && status_is_ok(s4_q.status);
  assign mb_tag_o = s4_q.tag;

  assign qop_valid_o = s4_valid_q && (s4_q.route == ROUTE_CREATE) && status_is_ok(
      s4_q.status
  ) && !qop_sent_q;
  assign qop_o = s4_q.qop;

  assign fire = (cpl_valid_o && cpl_ready_i) || (dq_valid_o && dq_ready_i)
      || (direct_valid_o && direct_ready_i) || (mb_valid_o && mb_ready_i);
  assign advance = !s4_valid_q || fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qop_sent_q <= 1'b0;
      qop_done_q <= 1'b0;
      hit_sent_q <= 1'b0;
      dq_waits_q <= 1'b0;
    end else if (clr_i) begin
      qop_sent_q <= 1'b0;
      qop_done_q <= 1'b0;
      hit_sent_q <= 1'b0;
      dq_waits_q <= 1'b0;
    end else begin
      if (fire) begin
        qop_sent_q <= 1'b0;
        qop_done_q <= 1'b0;
        hit_sent_q <= 1'b0;
        dq_waits_q <= 1'b0;
      end else begin
        if (dq_valid_o) begin
          dq_waits_q <= 1'b1;
        end
        if (hit_valid_o && hit_ready_i) begin
          hit_sent_q <= 1'b1;
        end
        if (qop_valid_o && qop_ready_i) begin
          qop_sent_q <= 1'b1;
        end
        if (qop_rsp_valid_i) begin
          qop_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (qop_rsp_valid_i) begin
      qop_status_q <= qop_rsp_i;
    end
  end

  assign hit_valid_o = s4_valid_q && aborted && !hit_sent_q;
  assign hit_o = first_hit(hit_vec);

  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;

  // Checks
  logic [4:0] routes;

  assign routes = {cpl_valid_o, dq_valid_o, direct_valid_o, mb_valid_o, qop_valid_o};

  `TN_ASSERT_HANDSHAKE(DecCplStable, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DecDqStable, dq_valid_o, dq_ready_i, dq_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DecMbStable, mb_valid_o, mb_ready_i, mb_tag_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DecQopStable, qop_valid_o, qop_ready_i, qop_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_HANDSHAKE(DecHitStable, hit_valid_o, hit_ready_i, hit_o, clk_i, rst_ni && !clr_i)
  `TN_ASSERT_IMPL(DecQopRspExpected, qop_rsp_valid_i, qop_sent_q && !qop_done_q, clk_i, rst_ni)
  `TN_ASSERT_HANDSHAKE(DecDirectStable, direct_valid_o, direct_ready_i, direct_o, clk_i,
                       rst_ni && !clr_i)
  `TN_ASSERT_ONEHOT0(DecOneRoute, routes, clk_i, rst_ni)
  `TN_COVER(DecNoDataQueued, dq_valid_o && dq_ready_i && no_data, clk_i, rst_ni)
  `TN_ASSERT_IMPL(DecMailboxAdminOnly, mb_valid_o, s4_q.tag < TAG_W'(ADMIN_TAGS), clk_i, rst_ni)

endmodule
