// =============================================================================
// dgn_cov_write.sv : coverage file writer bound into dgn_top
// =============================================================================

// The top-level harness has its own main and never writes the coverage file,
// so this module writes it from a final block while the model still exists.
module dgn_cov_write;

  import "DPI-C" context function void dgn_cov_write_file();

  final dgn_cov_write_file();

endmodule

bind dgn_top dgn_cov_write u_cov_write ();
