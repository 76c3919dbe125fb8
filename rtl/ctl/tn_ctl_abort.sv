// Abort slots for the cancel-by-CID hook
//
// Arming a slot records the next fetch sequence number and the number of
// I/O commands fetched but not yet completion-requested. tn_cmd matches only
// commands older than that sequence number. A slot closes as aborted on a
// hit and as not aborted once every command counted at arming has asked for
// its completion.
module tn_ctl_abort
  import tn_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clr_i,
    output logic                                busy_o,
    input  logic                                io_fetch_i,
    input  seq_t                                io_fetch_seq_i,
    input  logic                                cpl_note_valid_i,
    input  seq_t                                cpl_note_seq_i,
    input  logic        [ABORT_SLOTS-1:0]       arm_i,
    input  logic        [ABORT_SLOTS-1:0]       release_i,
    input  logic        [ABORT_SLOTS-1:0]       id_write_i,
    // ABORT_ID bits [31:24] are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [           31:0]       id_wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ABORT_SLOTS-1:0]       armed_o,
    output logic        [ABORT_SLOTS-1:0]       closed_o,
    output logic        [ABORT_SLOTS-1:0]       aborted_o,
    output logic        [ABORT_SLOTS-1:0][31:0] id_o,
    output abort_slot_t [ABORT_SLOTS-1:0]       slots_o,
    input  logic                                hit_valid_i,
    input  abort_hit_t                          hit_i,
    output logic                                done_o
);

  `include "tn_assert.svh"

  localparam int unsigned COUNT_W = TAG_W + 1;

  logic [COUNT_W-1:0] io_count_q, io_count_d;
  seq_t next_seq_q;
  seq_t arm_seq;
  logic done_q;

  logic [ABORT_SLOTS-1:0] armed_q, closed_q, aborted_q;
  logic [ABORT_SLOTS-1:0] close;
  logic [COUNT_W-1:0] count_q[ABORT_SLOTS];
  seq_t seq_q[ABORT_SLOTS];
  qid_t sqid_q[ABORT_SLOTS];
  cid_t cid_q[ABORT_SLOTS];

  // Sequence numbers wrap at 16 bits, so "before" is the sign of the
  // difference. This holds while fewer than 32,768 commands separate the two.
  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // I/O commands between fetch and completion request
  always_comb begin
    io_count_d = io_count_q;
    case ({
      io_fetch_i, cpl_note_valid_i
    })
      2'b10:   io_count_d = io_count_q + 1'b1;
      2'b01:   io_count_d = io_count_q - 1'b1;
      default: io_count_d = io_count_q;
    endcase
  end

  assign arm_seq = io_fetch_i ? io_fetch_seq_i + 1'b1 : next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_count_q <= '0;
      next_seq_q <= '0;
    end else begin
      io_count_q <= clr_i ? '0 : io_count_d;
      if (clr_i) begin
        next_seq_q <= '0;
      end else if (io_fetch_i) begin
        next_seq_q <= io_fetch_seq_i + 1'b1;
      end
    end
  end

  // Slots
  for (genvar s = 0; s < ABORT_SLOTS; s++) begin : g_slot
    logic hit;
    logic older_note;

    assign hit = hit_valid_i && (hit_i.slot == s[$bits(hit_i.slot)-1:0]);
    assign older_note = cpl_note_valid_i && seq_before(cpl_note_seq_i, seq_q[s]);
    assign close[s] = armed_q[s] && (hit || (count_q[s] == '0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[s]   <= 1'b0;
        closed_q[s]  <= 1'b0;
        aborted_q[s] <= 1'b0;
        count_q[s]   <= '0;
        seq_q[s]     <= '0;
        sqid_q[s]    <= '0;
        cid_q[s]     <= '0;
      end else if (clr_i) begin
        armed_q[s]   <= 1'b0;
        closed_q[s]  <= 1'b0;
        aborted_q[s] <= 1'b0;
        count_q[s]   <= '0;
      end else begin
        if (armed_q[s]) begin
          if (close[s]) begin
            armed_q[s]   <= 1'b0;
            closed_q[s]  <= 1'b1;
            aborted_q[s] <= hit;
          end else if (older_note && (count_q[s] != '0)) begin
            count_q[s] <= count_q[s] - 1'b1;
          end
        end else begin
          if (release_i[s]) begin
            closed_q[s]  <= 1'b0;
            aborted_q[s] <= 1'b0;
          end
          if (arm_i[s] && (release_i[s] || !closed_q[s])) begin
            armed_q[s]   <= 1'b1;
            closed_q[s]  <= 1'b0;
            aborted_q[s] <= 1'b0;
            count_q[s]   <= io_count_d;
            seq_q[s]     <= arm_seq;
          end
          if (id_write_i[s]) begin
            cid_q[s]  <= id_wdata_i[CID_W-1:0];
            sqid_q[s] <= id_wdata_i[16+:QID_W];
          end
        end
      end
    end

    assign slots_o[s] = '{valid: armed_q[s], sqid: sqid_q[s], cid: cid_q[s], seq: seq_q[s]};
    assign id_o[s] = 32'({sqid_q[s], cid_q[s]});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= !clr_i && (close != '0);
    end
  end

  assign armed_o = armed_q;
  assign closed_o = closed_q;
  assign aborted_o = aborted_q;
  assign done_o = done_q;
  // Registered only, because busy feeds the Q-channel's qactive_o and must
  // not open a path from the back-end response port. A closing slot comes
  // from tn_cmd activity, which keeps the instance busy in that cycle anyway.
  assign busy_o = done_q;

  // Checks
  `TN_ASSERT(AbortCountNoUnderflow, !cpl_note_valid_i || io_fetch_i || (io_count_q != '0), clk_i,
             rst_ni)
  `TN_ASSERT(AbortCountInRange, io_count_q <= COUNT_W'(NUM_IO_TAGS), clk_i, rst_ni)
  `TN_ASSERT(AbortArmedNotClosed, (armed_q & closed_q) == '0, clk_i, rst_ni)
  `TN_ASSERT(AbortAbortedOnlyClosed, (aborted_q & ~closed_q) == '0, clk_i, rst_ni)
  `TN_COVER(AbortClosedByHit, hit_valid_i && (close != '0), clk_i, rst_ni)
  `TN_COVER(AbortClosedByCount, !hit_valid_i && (close != '0), clk_i, rst_ni)

endmodule
