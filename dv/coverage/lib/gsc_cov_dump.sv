// Writes the coverage counts of a coverage build when the simulation ends
module gsc_cov_dump;
  import "DPI-C" function void gsc_cov_write();

  final gsc_cov_write();
endmodule
