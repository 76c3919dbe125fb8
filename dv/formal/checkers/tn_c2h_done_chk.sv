// A buffer-to-host move is reported only after its host writes, at the tn_dma ports
//
// Each dgo move opens a move that owes one beat of host writes for every
// 32-byte line the host segments of its chunk's pieces touch, because bursts
// are cut at 256-byte blocks. Moves are served in dgo order, so each host
// write request taken by tn_hif pays the oldest move that still owes beats,
// and must fit in it. A devt for the move must find it the oldest open move
// with nothing owed, or once moves have stopped for a reset, with an error
// status. A drop owes no writes, and its devt must name a slot with a drop
// waiting.
module tn_c2h_done_chk
  import tn_pkg::*;
#(
    parameter int unsigned DEPTH = NUM_SLOTS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic move_en_i,

    // Only slot, direction and host segments are followed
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
    input logic       hwr_valid_i,
    input logic       hwr_ready_i,
    input hwr_req_t   hwr_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SIDX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned DEPTH_W = $clog2(DEPTH);
  localparam int unsigned OWED_W = 12;

  typedef logic [OWED_W-1:0] owed_t;

  function automatic owed_t lines(hseg_t seg);
    if (seg.len == '0) begin
      return '0;
    end
    return owed_t'(((SEGLEN_W + 1)'(seg.addr[4:0]) + (SEGLEN_W + 1)'(seg.len) - 1'b1) >> 5) + 1'b1;
  endfunction

  owed_t [NUM_SLOTS-1:0] need_q;
  logic [NUM_SLOTS-1:0] drop_q, drop_d;
  logic piece_open_q;
  slot_t [DEPTH-1:0] slot_q, slot_d;
  owed_t [DEPTH-1:0] owed_q, owed_d;
  logic [DEPTH_W:0] count_q, count_d;

  logic dmac_fire, dgo_fire, devt_fire, hwr_fire;
  logic [DEPTH-1:0] owing;
  logic [DEPTH_W-1:0] payer;
  logic have_payer;
  logic overflow;

  assign dmac_fire = dmac_valid_i && dmac_ready_i && !dmac_i.h2c;
  assign dgo_fire  = dgo_valid_i && dgo_ready_i && !dgo_i.drop;
  assign devt_fire = devt_valid_i && devt_ready_i && !devt_i.h2c && !devt_i.drop;
  assign hwr_fire  = hwr_valid_i && hwr_ready_i;

  // Oldest move that still owes beats
  always_comb begin
    payer = '0;
    have_payer = 1'b0;
    for (int unsigned i = DEPTH; i > 0; i--) begin
      owing[i-1] = (DEPTH_W + 1)'(i - 1) < count_q && owed_q[i-1] != '0;
      if (owing[i-1]) begin
        payer = DEPTH_W'(i - 1);
        have_payer = 1'b1;
      end
    end
  end

  always_comb begin
    slot_d   = slot_q;
    owed_d   = owed_q;
    count_d  = count_q;
    overflow = 1'b0;

    if (hwr_fire && have_payer) begin
      owed_d[payer] = owed_q[payer] - owed_t'(hwr_i.len) - 1'b1;
    end
    if (devt_fire && count_q != '0) begin
      for (int unsigned i = 0; i < DEPTH - 1; i++) begin
        slot_d[i] = slot_d[i+1];
        owed_d[i] = owed_d[i+1];
      end
      count_d = count_d - 1'b1;
    end
    if (dgo_fire) begin
      if (count_d < (DEPTH_W + 1)'(DEPTH)) begin
        slot_d[count_d[DEPTH_W-1:0]] = dgo_i.slot;
        owed_d[count_d[DEPTH_W-1:0]] = need_q[SIDX_W'(dgo_i.slot)];
        count_d = count_d + 1'b1;
      end else begin
        overflow = 1'b1;
      end
    end
    if (clr_i) begin
      count_d = '0;
    end
  end

  // Drops waiting for their event
  logic drop_fire, drop_done, drop_ok;

  assign drop_fire = dgo_valid_i && dgo_ready_i && dgo_i.drop;
  assign drop_done = devt_valid_i && devt_ready_i && !devt_i.h2c && devt_i.drop;
  assign drop_ok   = drop_q[SIDX_W'(devt_i.slot)];

  always_comb begin
    drop_d = drop_q;
    if (drop_done) begin
      drop_d[SIDX_W'(devt_i.slot)] = 1'b0;
    end
    if (drop_fire) begin
      drop_d[SIDX_W'(dgo_i.slot)] = 1'b1;
    end
    if (clr_i) begin
      drop_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      drop_q <= '0;
      piece_open_q <= 1'b0;
    end else begin
      count_q <= count_d;
      drop_q  <= drop_d;
      if (clr_i) begin
        piece_open_q <= 1'b0;
      end else if (dmac_fire) begin
        piece_open_q <= dmac_i.more;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
    owed_q <= owed_d;
    if (dmac_fire) begin
      need_q[SIDX_W'(dmac_i.slot)] <= (piece_open_q ? need_q[SIDX_W'(dmac_i.slot)] : '0) +
          lines(dmac_i.seg0) + lines(dmac_i.seg1);
    end
  end

  logic hwr_ok, devt_ok;

  assign hwr_ok = have_payer && owed_q[payer] > owed_t'(hwr_i.len);
  assign devt_ok = count_q != '0 && slot_q[0] == devt_i.slot
      && (owed_q[0] == '0 || (!move_en_i && devt_i.status != STATUS_OK));

  // No proof reaches a finished move within an affordable depth, so this
  // checker runs in simulation only
  HwrWithinMove :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) hwr_fire |-> hwr_ok);
  MoveDoneAfterWrites :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) devt_fire |-> devt_ok);
  C2hCheckerRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) !overflow);
  DropDoneAfterDgo :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) drop_done |-> drop_ok);
  OneDropPerSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      drop_fire |-> !drop_q[SIDX_W'(dgo_i.slot)]);

endmodule
