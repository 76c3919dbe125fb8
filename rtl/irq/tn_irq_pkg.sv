// Vector index sized to the vectors of this build
package tn_irq_pkg;

  import tn_pkg::NUM_VEC;

  localparam int unsigned VIDX_W = (NUM_VEC > 1) ? $clog2(NUM_VEC) : 1;

  typedef logic [VIDX_W-1:0] vidx_t;

endpackage
