// Completion request after the host writes of every chunk, at the tn_cmd ports
//
// A buffer-to-host move runs from its dgo until tn_dma reports it on devt,
// which tn_dma sends once the last host burst of the chunk has been issued.
// A drop runs from its dgo until its devt in the same way. A completion
// request must not name a tag with such a move or drop still running.
module tn_data_cpl_chk
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Only slot, tag and direction are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       dmac_valid_i,
    input logic       dmac_ready_i,
    input dma_chunk_t dmac_i,
    input logic       dgo_valid_i,
    input logic       dgo_ready_i,
    input dma_go_t    dgo_i,
    input logic       devt_valid_i,
    input logic       devt_ready_i,
    input dma_evt_t   devt_i,
    input logic       cpl_valid_i,
    input logic       cpl_ready_i,
    input cpl_req_t   cpl_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SIDX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;

  tag_t [NUM_SLOTS-1:0] slot_tag_q;
  logic [NUM_SLOTS-1:0] moving_q;

  logic dmac_fire, dgo_fire, devt_fire, cpl_fire;

  assign dmac_fire = dmac_valid_i && dmac_ready_i;
  assign dgo_fire  = dgo_valid_i && dgo_ready_i;
  assign devt_fire = devt_valid_i && devt_ready_i && (!devt_i.h2c || devt_i.drop);
  assign cpl_fire  = cpl_valid_i && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moving_q <= '0;
    end else if (clr_i) begin
      moving_q <= '0;
    end else begin
      if (devt_fire) begin
        moving_q[SIDX_W'(devt_i.slot)] <= 1'b0;
      end
      if (dgo_fire) begin
        moving_q[SIDX_W'(dgo_i.slot)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dmac_fire) begin
      slot_tag_q[SIDX_W'(dmac_i.slot)] <= dmac_i.tag;
    end
  end

  logic [NUM_SLOTS-1:0] tag_moving;
  logic cpl_ok;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      tag_moving[s] = moving_q[s] && slot_tag_q[s] == cpl_i.tag;
    end
  end

  assign cpl_ok = tag_moving == '0;

  // A move has finished at least once
  logic moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
    end else if (devt_fire) begin
      moved_q <= 1'b1;
    end
  end

  // The proof cannot reach a finished move within its depth, so its cover
  // lives in simulation only
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && !clr_i) begin
      CplAfterHostWrites : assert (!cpl_fire || cpl_ok);
    end
  end
`else
  CplAfterHostWrites :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) cpl_fire |-> cpl_ok);
  CoverCplAfterMove :
  cover property (@(posedge clk_i) disable iff (!rst_ni || clr_i) cpl_fire && moved_q);
`endif

endmodule
