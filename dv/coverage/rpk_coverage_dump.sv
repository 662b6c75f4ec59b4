// writes the run's coverage when the harness calls final()
module rpk_coverage_dump;

  import "DPI-C" function void rpk_coverage_write();

  final rpk_coverage_write();

endmodule

bind `RPK_COVERAGE_TOP rpk_coverage_dump u_coverage_dump ();
