// Outstanding host reads of one walker and its registered beat stage
module tn_prp_rtab
  import tn_pkg::*;
#(
    parameter  int unsigned READS = 16,
    localparam int unsigned IDX_W = $clog2(READS)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clr_i,
    input  logic                  issue_i,
    input  logic      [IDX_W-1:0] issue_idx_i,
    input  logic                  hrdb_valid_i,
    input  hrd_beat_t             hrdb_i,
    output logic      [READS-1:0] valid_o,
    output logic                  free_any_o,
    output logic      [IDX_W-1:0] free_idx_o,
    output logic                  beat_valid_o,
    output data_t                 beat_data_o,
    output logic      [IDX_W-1:0] beat_read_o,
    output logic                  beat_last_o,
    output logic                  beat_bad_o,
    output logic      [      3:0] beat_num_o
);

  `include "tn_assert.svh"

  logic [READS-1:0] valid_q;
  logic [3:0] count_q[READS];
  logic [IDX_W-1:0] read;

  assign read = IDX_W'(hrdb_i.ctx);

  // Lowest free entry
  always_comb begin
    free_any_o = 1'b0;
    free_idx_o = '0;
    for (int i = int'(READS) - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_any_o = 1'b1;
        free_idx_o = IDX_W'(unsigned'(i));
      end
    end
  end

  // Beat stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
    end else if (clr_i) begin
      beat_valid_o <= 1'b0;
    end else begin
      beat_valid_o <= hrdb_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hrdb_valid_i) begin
      beat_data_o <= hrdb_i.data;
      beat_read_o <= read;
      beat_last_o <= hrdb_i.last;
      beat_bad_o  <= (hrdb_i.resp != HRESP_OK);
      beat_num_o  <= count_q[read];
    end
  end

  // An entry is free again once its last beat has been through the stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned i = 0; i < READS; i++) begin
        count_q[i] <= '0;
      end
    end else if (clr_i) begin
      valid_q <= '0;
      for (int unsigned i = 0; i < READS; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      if (issue_i) begin
        valid_q[issue_idx_i] <= 1'b1;
      end
      if (beat_valid_o && beat_last_o) begin
        valid_q[beat_read_o] <= 1'b0;
      end
      if (hrdb_valid_i) begin
        count_q[read] <= hrdb_i.last ? 4'd0 : count_q[read] + 1'b1;
      end
    end
  end

  assign valid_o = valid_q;

  `TN_ASSERT_IMPL(BeatHasRead, hrdb_valid_i, valid_q[read], clk_i, rst_ni)
  `TN_ASSERT_IMPL(IssueToFreeEntry, issue_i, !valid_q[issue_idx_i], clk_i, rst_ni)

endmodule
