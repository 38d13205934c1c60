// Writes the coverage counters of a top-level run when the simulation ends.
module sct_cov_dump;

  import "DPI-C" function void sct_cov_write();

  final sct_cov_write();

endmodule

bind sct_core sct_cov_dump u_cov_dump ();
