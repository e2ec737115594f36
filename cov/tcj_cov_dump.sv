// Coverage dump at end of simulation

module tcj_cov_dump;

  import "DPI-C" function void tcj_cov_write();

  // Write the coverage data once the testbench calls final()
  final tcj_cov_write();

endmodule

bind tcj_top tcj_cov_dump cov_dump ();
