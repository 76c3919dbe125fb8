// Next set bit after a pointer, with wrap, found in two levels
//
// The vector is cut into groups of 16 with an any bit each. We look first in
// the pointer's own group above the pointer, then in the first busy group
// after it, and only then wrap to the first busy group, so the pick is fair
// across every bit however the set bits fall into groups.
module tn_arb_pick #(
    parameter  int unsigned WIDTH = 129,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] vec_i,
    input  logic [IDX_W-1:0] last_i,
    output logic             found_o,
    output logic [IDX_W-1:0] pick_o
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = (WIDTH + GROUP - 1) / GROUP;
  localparam int unsigned GIDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PAD_W = GROUPS * GROUP;
  localparam int unsigned FULL_W = GIDX_W + GROUP_W;

  logic [PAD_W-1:0] padded;
  logic [FULL_W-1:0] last_full;
  logic [GROUPS-1:0][GROUP-1:0] group_bits;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_after;
  logic [GIDX_W-1:0] last_group;
  logic [GROUP_W-1:0] last_bit;
  logic [GROUP-1:0] own_above;
  logic [GROUP-1:0] above_mask;

  logic after_found, any_found;
  logic [GIDX_W-1:0] after_group, any_group, chosen_group;
  logic [  GROUP-1:0] chosen_bits;
  logic [GROUP_W-1:0] chosen_bit;
  // Bits above the vector width are zero when the vector is narrower
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FULL_W-1:0] pick_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    padded = '0;
    padded[WIDTH-1:0] = vec_i;
    last_full = '0;
    last_full[IDX_W-1:0] = last_i;
  end

  assign last_group = last_full[FULL_W-1:GROUP_W];
  assign last_bit   = last_full[GROUP_W-1:0];

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_bits[g]  = padded[g*GROUP+:GROUP];
      group_any[g]   = |group_bits[g];
      group_after[g] = group_any[g] && (g > 32'(last_group));
    end
    for (int unsigned b = 0; b < GROUP; b++) begin
      above_mask[b] = (b > 32'(last_bit));
    end
  end

  assign own_above = group_bits[last_group] & above_mask;

  // First busy group after the pointer and first busy group overall
  always_comb begin
    after_found = 1'b0;
    after_group = '0;
    any_found   = 1'b0;
    any_group   = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_after[g] && !after_found) begin
        after_found = 1'b1;
        after_group = GIDX_W'(g);
      end
      if (group_any[g] && !any_found) begin
        any_found = 1'b1;
        any_group = GIDX_W'(g);
      end
    end
  end

  always_comb begin
    if (|own_above) begin
      chosen_group = last_group;
      chosen_bits  = own_above;
    end else if (after_found) begin
      chosen_group = after_group;
      chosen_bits  = group_bits[after_group];
    end else begin
      chosen_group = any_group;
      chosen_bits  = group_bits[any_group];
    end
  end

  always_comb begin
    logic bit_found;
    bit_found  = 1'b0;
    chosen_bit = '0;
    for (int unsigned b = 0; b < GROUP; b++) begin
      if (chosen_bits[b] && !bit_found) begin
        bit_found  = 1'b1;
        chosen_bit = GROUP_W'(b);
      end
    end
  end

  assign found_o = any_found;
  assign pick_full = {chosen_group, chosen_bit};
  assign pick_o = pick_full[IDX_W-1:0];

endmodule
