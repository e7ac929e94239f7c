// bound into each testbench top of a coverage build
module aly_coverage_hook;
  import "DPI-C" context function void aly_coverage_open();
  import "DPI-C" context function void aly_coverage_write();

  initial aly_coverage_open();

  final aly_coverage_write();
endmodule
