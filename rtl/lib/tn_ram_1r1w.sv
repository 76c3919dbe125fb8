// One-read one-write RAM wrapper
//
// Synchronous read with one cycle of latency. A read of the address being
// written in the same cycle returns the old word, so callers that need the
// new value bypass it themselves. There is no write mask, because the
// macros behind this wrapper have none.
module tn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             ret_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "tn_assert.svh"

`ifdef TN_ASAP7
  // Register file shapes in the ASAP7 platform
  localparam int unsigned NUM_SHAPES = 3;
  localparam int unsigned FLOP_MAX_BITS = 4096;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Macro area in square microns, rounded
  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 275;
      1: return 229;
      default: return 82;
    endcase
  endfunction

  function automatic int unsigned shape_cost(int unsigned shape);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
    cols = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
    return rows * cols * shape_area(shape);
  endfunction

  function automatic int unsigned cheapest_shape();
    int unsigned best;
    best = 0;
    for (int unsigned shape = 1; shape < NUM_SHAPES; shape++) begin
      if (shape_cost(shape) < shape_cost(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro
    localparam int unsigned SHAPE = cheapest_shape();
    localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
    localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;
    localparam int unsigned LOW_W = (AW < TILE_AW) ? AW : TILE_AW;

    logic [TILE_AW-1:0] tile_waddr;
    logic [TILE_AW-1:0] tile_raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_q;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] row_rdata[ROWS];
    logic [TILE_WIDTH-1:0] wmask;

    // Address split
    always_comb begin
      tile_waddr = '0;
      tile_raddr = '0;
      tile_waddr[LOW_W-1:0] = waddr_i[LOW_W-1:0];
      tile_raddr[LOW_W-1:0] = raddr_i[LOW_W-1:0];
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_W'(waddr_i >> TILE_AW);
      assign rrow = ROW_W'(raddr_i >> TILE_AW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end
    assign wmask = '1;

    // Read row select
    // Only the addressed row is read, and the others hold their last word,
    // so the row select is held from the read that owns the output.
    always_ff @(posedge clk_i) begin
      if (re_i && !ret_i) begin
        rrow_q <= rrow;
      end
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_we;
      logic tile_re;

      assign tile_we = we_i && !ret_i && (wrow == ROW_W'($unsigned(row)));
      assign tile_re = re_i && !ret_i && (rrow == ROW_W'($unsigned(row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (SHAPE == 0) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata)
          );
        end
      end
    end

    // Padding columns are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rdata_row = row_rdata[rrow_q];
    assign rdata_o   = rdata_row[WIDTH-1:0];
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i && !ret_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i && !ret_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i && !ret_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i && !ret_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  // Checks
  // The storage has no reset, and rst_ni only holds these checks off until
  // the callers' address flops have been reset. Synthesis drops it with them.
  `TN_ASSERT(RamWaddrInRange, !we_i || (32'(waddr_i) < DEPTH), clk_i, rst_ni)
  `TN_ASSERT(RamRaddrInRange, !re_i || (32'(raddr_i) < DEPTH), clk_i, rst_ni)

endmodule
