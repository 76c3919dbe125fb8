// One-read one-write RAM wrapper
//
// Synchronous read with one cycle of latency. A read of the address being
// written in the same cycle returns the old word, so callers that need the
// new value bypass it themselves. There is no write mask, because the
// macros behind this wrapper have none. PORT_REG puts a register stage in
// front of both ports, which delays every write and read by one cycle and
// leaves the ordering between them as it was.
module tn_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit PORT_REG = 1'b0,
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
  // Arrays below this size stay in flops. The flow refuses larger ones, and
  // at exactly this size the tiles are already smaller than the flops.
  localparam int unsigned MACRO_MIN_BITS = 4096;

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

  localparam bit USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flop
    logic             we;
    logic             re;
    logic [   AW-1:0] waddr;
    logic [   AW-1:0] raddr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    if (PORT_REG) begin : g_port_reg
      logic             we_q;
      logic             re_q;
      logic [   AW-1:0] waddr_q;
      logic [   AW-1:0] raddr_q;
      logic [WIDTH-1:0] wdata_q;

      // The enables follow the ports every cycle, so they need no reset
      always_ff @(posedge clk_i) begin
        we_q    <= we_i;
        re_q    <= re_i;
        waddr_q <= waddr_i;
        raddr_q <= raddr_i;
        wdata_q <= wdata_i;
      end

      assign we    = we_q;
      assign re    = re_q;
      assign waddr = waddr_q;
      assign raddr = raddr_q;
      assign wdata = wdata_q;
    end else begin : g_port
      assign we    = we_i;
      assign re    = re_i;
      assign waddr = waddr_i;
      assign raddr = raddr_i;
      assign wdata = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (we && !ret_i) begin
        mem_q[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re && !ret_i) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef TN_ASAP7
  if (USE_MACROS) begin : g_macro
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
    logic [PAD_W-1:0] wdata_tiles;
    logic [PAD_W-1:0] row_rdata[ROWS];
    logic [TILE_WIDTH-1:0] wmask;
    logic read;
    logic [ROW_W-1:0] read_row;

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

    // Port stage
    // Each write data flop drives one tile per row. The addresses and enables
    // are registered again in every row below.
    if (PORT_REG) begin : g_port_reg
      logic [PAD_W-1:0] wdata_q;
      logic re_q;
      logic [ROW_W-1:0] rrow_p_q;

      always_ff @(posedge clk_i) begin
        wdata_q  <= wdata_pad;
        re_q     <= re_i;
        rrow_p_q <= rrow;
      end

      assign wdata_tiles = wdata_q;
      assign read = re_q;
      assign read_row = rrow_p_q;
    end else begin : g_port
      assign wdata_tiles = wdata_pad;
      assign read = re_i;
      assign read_row = rrow;
    end

    // Read row select
    // Only the addressed row is read, and the others hold their last word,
    // so the row select is held from the read that owns the output.
    always_ff @(posedge clk_i) begin
      if (read && !ret_i) begin
        rrow_q <= read_row;
      end
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_we;
      logic tile_re;
      logic [TILE_AW-1:0] row_waddr;
      logic [TILE_AW-1:0] row_raddr;

      if (PORT_REG) begin : g_row_reg
        logic we_q;
        logic re_q;
        logic [TILE_AW-1:0] waddr_q;
        logic [TILE_AW-1:0] raddr_q;

        // One copy per row, so no flop drives more than one row of tiles.
        // Keep stops synthesis from merging the copies back into one.
        (* keep *)
        always_ff @(posedge clk_i) begin
          we_q    <= we_i && (wrow == ROW_W'($unsigned(row)));
          re_q    <= re_i && (rrow == ROW_W'($unsigned(row)));
          waddr_q <= tile_waddr;
          raddr_q <= tile_raddr;
        end

        assign tile_we   = we_q && !ret_i;
        assign tile_re   = re_q && !ret_i;
        assign row_waddr = waddr_q;
        assign row_raddr = raddr_q;
      end else begin : g_row_port
        assign tile_we   = we_i && !ret_i && (wrow == ROW_W'($unsigned(row)));
        assign tile_re   = re_i && !ret_i && (rrow == ROW_W'($unsigned(row)));
        assign row_waddr = tile_waddr;
        assign row_raddr = tile_raddr;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_tiles[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (SHAPE == 0) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (row_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (row_raddr),
              .rdata_out(tile_rdata)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (row_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (row_raddr),
              .rdata_out(tile_rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (row_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (row_raddr),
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
  end
`endif

  // Checks
  // The storage has no reset, and rst_ni only holds these checks off until
  // the callers' address flops have been reset. Synthesis drops it with them.
  `TN_ASSERT(RamWaddrInRange, !we_i || (32'(waddr_i) < DEPTH), clk_i, rst_ni)
  `TN_ASSERT(RamRaddrInRange, !re_i || (32'(raddr_i) < DEPTH), clk_i, rst_ni)

endmodule
