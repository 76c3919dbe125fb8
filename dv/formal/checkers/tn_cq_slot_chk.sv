// No CQE lands on a slot of the admin CQ that the host has not released
//
// We watch the CQE writes of tn_cq and the host's head doorbells for CQ 0.
// A slot holds an entry from its CQE write until a head doorbell moves past
// it. A CQE write into the CQ must fall on a slot that holds no entry and
// must leave at most size entries held, because a full CQ keeps one slot
// empty. Where CQ 0 is the only queue (ONLY_CQ), every CQE write must also
// fall inside it, 16-byte aligned.
module tn_cq_slot_chk
  import tn_pkg::*;
#(
    parameter int unsigned MAX_ENTRIES = 4096,
    parameter bit          ONLY_CQ     = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Only ACQS and the page bits of ACQ describe CQ 0
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   adm_load_i,
    input aqa_t   aqa_i,
    input haddr_t acq_i,

    input logic    db_valid_i,
    input logic    db_ready_i,
    input db_evt_t db_i,

    input logic     hwr_valid_i,
    input logic     hwr_ready_i,
    input hwr_req_t hwr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [MAX_ENTRIES-1:0] held_o,
    output qptr_t                  head_o,
    output logic                   tracked_o
);

  localparam int unsigned SLOT_W = $clog2(MAX_ENTRIES);
  localparam int unsigned ENT_W = QPTR_W + 1;

  logic tracked_q;
  qptr_t size_q, head_q;
  haddr_t base_q;
  logic [MAX_ENTRIES-1:0] held_q, held_d;
  logic [ENT_W-1:0] held_count_q, held_count_d;
  logic adm_load_q;

  logic db_fire, cqe_fire, adm_edge;
  logic [HADDR_W-1:0] offset;
  logic cqe_in_cq;
  logic [SLOT_W-1:0] cqe_slot;

  assign db_fire = db_valid_i && db_ready_i && db_i.cq && db_i.qid == '0;
  assign cqe_fire = hwr_valid_i && hwr_ready_i;
  assign adm_edge = adm_load_i && !adm_load_q;
  assign offset = hwr_i.addr - base_q;
  assign cqe_in_cq = hwr_i.addr >= base_q && offset[3:0] == '0
      && offset[HADDR_W-1:4] <= (HADDR_W - 4)'(size_q);
  assign cqe_slot = SLOT_W'(offset[HADDR_W-1:4]);

  assign held_o = held_q;
  assign head_o = head_q;
  assign tracked_o = tracked_q;

  function automatic logic [ENT_W-1:0] ent_dist(qptr_t from, qptr_t to);
    if (to >= from) begin
      return ENT_W'(to) - ENT_W'(from);
    end
    return ENT_W'(to) + ENT_W'(size_q) + 1'b1 - ENT_W'(from);
  endfunction

  // Host release moves the head, one slot per step
  always_comb begin
    held_d = held_q;
    held_count_d = held_count_q;
    if (tracked_q && db_fire && db_i.value <= size_q) begin
      for (int unsigned step = 0; step < MAX_ENTRIES; step++) begin
        qptr_t slot;
        slot = (32'(head_q) + step > 32'(size_q)) ? qptr_t'(32'(head_q) + step - 32'(size_q) - 1)
            : qptr_t'(32'(head_q) + step);
        if (step < 32'(ent_dist(head_q, db_i.value)) && held_d[SLOT_W'(slot)]) begin
          held_d[SLOT_W'(slot)] = 1'b0;
          held_count_d = held_count_d - 1'b1;
        end
      end
    end
    if (tracked_q && cqe_fire && cqe_in_cq && !held_q[cqe_slot]) begin
      held_d[cqe_slot] = 1'b1;
      held_count_d = held_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      held_q <= '0;
      held_count_q <= '0;
      adm_load_q <= 1'b0;
    end else begin
      adm_load_q <= adm_load_i;
      held_q <= held_d;
      held_count_q <= held_count_d;
      if (tracked_q && db_fire && db_i.value <= size_q) begin
        head_q <= db_i.value;
      end
      if (adm_edge) begin
        tracked_q <= 32'(aqa_i.acqs) < MAX_ENTRIES;
        size_q <= qptr_t'(aqa_i.acqs);
        base_q <= {acq_i[HADDR_W-1:PAGE_SHIFT], PAGE_SHIFT'(0)};
        head_q <= '0;
        held_q <= '0;
        held_count_q <= '0;
      end
      if (clr_i) begin
        tracked_q <= 1'b0;
      end
    end
  end

  logic cqe_ok;

  assign cqe_ok = !tracked_q || (cqe_in_cq ? !held_q[cqe_slot] && 32'(held_count_q) < 32'(size_q)
      : !ONLY_CQ);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CqeOnReleasedSlot : assert (!cqe_fire || cqe_ok);
      CoverCqFull : cover (tracked_q && 32'(held_count_q) == 32'(size_q) && size_q != '0);
      CoverCqeAfterWrap : cover (cqe_fire && tracked_q && cqe_ok && cqe_slot == '0 && head_q != '0);
    end
  end
`else
  CqeOnReleasedSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cqe_fire |-> cqe_ok);
  CoverCqeAfterWrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cqe_fire && tracked_q && cqe_ok && cqe_slot == '0 && head_q != '0);
`endif

endmodule
