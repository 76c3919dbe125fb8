// Writes the coverage counters from the final blocks of tn_top
module tn_cov_final;

  import "DPI-C" function void tn_cov_write();

  final tn_cov_write();

endmodule

bind tn_top tn_cov_final u_cov_final ();
