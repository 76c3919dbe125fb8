// Single-port RAM wrapper
//
// One access a cycle, read or write. Read data appears one cycle after a
// read and holds until the next read. There is no write mask.
module tn_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             ret_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "tn_assert.svh"

`ifdef TN_ASAP7
  // Single-port SRAM shapes in the ASAP7 platform
  localparam int unsigned NUM_SHAPES = 5;
  // Arrays below this size stay in flops. The flow refuses larger ones, and
  // at exactly this size the tiles are already smaller than the flops.
  localparam int unsigned MACRO_MIN_BITS = 4096;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 256;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 32;
      default: return 64;
    endcase
  endfunction

  // Macro area in square microns, rounded
  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 2752;
      1: return 1517;
      2: return 3354;
      3: return 344;
      default: return 344;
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

  if (DEPTH * WIDTH >= MACRO_MIN_BITS) begin : g_macro
    localparam int unsigned SHAPE = cheapest_shape();
    localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
    localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;
    localparam int unsigned LOW_W = (AW < TILE_AW) ? AW : TILE_AW;

    logic [TILE_AW-1:0] tile_addr;
    logic [  ROW_W-1:0] row_sel;
    logic [  ROW_W-1:0] rrow_q;
    logic [  PAD_W-1:0] wdata_pad;
    logic [  PAD_W-1:0] row_rdata [ROWS];

    // Address split
    always_comb begin
      tile_addr = '0;
      tile_addr[LOW_W-1:0] = addr_i[LOW_W-1:0];
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr_i >> TILE_AW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Read row select
    // A write leaves every macro output alone, so the select moves only on
    // a read to keep the last read word on rdata_o.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i && !ret_i) begin
        rrow_q <= row_sel;
      end
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_en;

      assign tile_en = en_i && !ret_i && (row_sel == ROW_W'($unsigned(row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (SHAPE == 0) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (SHAPE == 1) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (SHAPE == 2) begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (SHAPE == 3) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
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
      if (en_i && !ret_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !ret_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  // Checks
  // The storage has no reset, and rst_ni only holds these checks off until
  // the callers' address flops have been reset. Synthesis drops it with them.
  `TN_ASSERT(RamAddrInRange, !en_i || (32'(addr_i) < DEPTH), clk_i, rst_ni)

endmodule
