// A CQE's SQ head covers the command's own entry unless its fetch, or an
// older fetch of the same SQ, had not fully arrived when the command completed
module tn_sqhd_chk
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // tn_sqf: SQE row read, completion info, fetch table
    input logic                                         row_read_i,
    input fidx_t                                        row_fidx_i,
    input logic                                         cinfo_valid_i,
    input tag_t                                         cinfo_tag_i,
    input logic  [FETCH_ENTRIES-1:0]                    free_i,
    input logic                                         done_load_i,
    input fidx_t                                        done_fidx_i,
    input logic                                         fdone_valid_i,
    input logic                                         fdone_ready_i,
    input logic  [FETCH_ENTRIES-1:0]                    arrived_i,
    input logic  [FETCH_ENTRIES-1:0][FETCH_ENTRIES-1:0] older_i,

    // tn_cq: completion taken, SQ head read taken
    input logic cpl_take_i,
    input tag_t cpl_tag_i,
    input logic sqh_read_i,
    input tag_t sqh_read_tag_i
);

  // A fetch table entry is reused, so each use gets a generation number. It
  // moves on when the entry is freed, which can be well after its fetch-done
  // was loaded, since the entry keeps its SQEs until they are handed over.
  localparam int unsigned GEN_W = 16;
  typedef logic [GEN_W-1:0] gen_t;

  gen_t [FETCH_ENTRIES-1:0] gen_q;
  logic [FETCH_ENTRIES-1:0] loaded_q;

  // The SQE's completion info goes out two cycles after its row is read. The
  // generation is taken at the read, since the last read can free the entry.
  logic [1:0] row_valid_q;
  fidx_t [1:0] row_fidx_q;
  gen_t [1:0] row_gen_q;

  // The fetch-done register
  logic pend_valid_q;
  fidx_t pend_fidx_q;
  gen_t pend_gen_q;

  // Per tag: its fetch, and whether the rule exempts it
  fidx_t tag_fidx_q[NUM_TAGS];
  gen_t tag_gen_q[NUM_TAGS];
  logic tag_exempt_q[NUM_TAGS];

  fidx_t read_fidx;
  gen_t read_gen;
  logic read_reported;
  fidx_t cpl_fidx;
  logic cpl_in_table;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      loaded_q <= '0;
      row_valid_q <= '0;
      pend_valid_q <= 1'b0;
    end else if (clr_i) begin
      for (int unsigned f = 0; f < FETCH_ENTRIES; f++) begin
        gen_q[f] <= gen_q[f] + 1'b1;
      end
      loaded_q <= '0;
      row_valid_q <= '0;
      pend_valid_q <= 1'b0;
    end else begin
      if (done_load_i) begin
        loaded_q[done_fidx_i] <= 1'b1;
      end
      for (int unsigned f = 0; f < FETCH_ENTRIES; f++) begin
        if (free_i[f]) begin
          gen_q[f] <= gen_q[f] + 1'b1;
          loaded_q[f] <= 1'b0;
        end
      end
      row_valid_q <= {row_valid_q[0], row_read_i};
      if (done_load_i) begin
        pend_valid_q <= 1'b1;
      end else if (fdone_valid_i && fdone_ready_i) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_fidx_q <= {row_fidx_q[0], row_fidx_i};
    row_gen_q  <= {row_gen_q[0], gen_q[row_fidx_i]};
    if (done_load_i) begin
      pend_fidx_q <= done_fidx_i;
      pend_gen_q  <= gen_q[done_fidx_i];
    end
    if (cinfo_valid_i) begin
      tag_fidx_q[cinfo_tag_i] <= row_fidx_q[1];
      tag_gen_q[cinfo_tag_i]  <= row_gen_q[1];
    end
    if (cpl_take_i) begin
      tag_exempt_q[cpl_tag_i] <= cpl_in_table && !loaded_q[cpl_fidx]
          && !(arrived_i[cpl_fidx] && (older_i[cpl_fidx] == '0));
    end
  end

  // A fetch whose fetch-done is not yet loaded is exempt while it or an
  // older fetch of its SQ is arriving. Once loaded, its fetch-done is either
  // in the register or taken by tn_qtab.
  assign cpl_fidx = tag_fidx_q[cpl_tag_i];
  assign cpl_in_table = (gen_q[cpl_fidx] == tag_gen_q[cpl_tag_i]);

  assign read_fidx = tag_fidx_q[sqh_read_tag_i];
  assign read_gen = tag_gen_q[sqh_read_tag_i];
  assign read_reported = ((gen_q[read_fidx] != read_gen) || loaded_q[read_fidx])
      && !(pend_valid_q && (pend_fidx_q == read_fidx) && (pend_gen_q == read_gen));

  SqeHasRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) cinfo_valid_i |-> row_valid_q[1]);
  SqhdCoversOwnEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      sqh_read_i |-> (read_reported || tag_exempt_q[sqh_read_tag_i]));

endmodule
