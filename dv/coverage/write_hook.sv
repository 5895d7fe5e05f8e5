// Coverage dump for a C++ harness whose main does not write the counters
`default_nettype none

module mlg_coverage_write_hook;

  import "DPI-C" function void mlg_coverage_write();

  // The harness calls final() before its context is freed, which is the
  // last moment the counters still exist.
  final mlg_coverage_write();

endmodule

