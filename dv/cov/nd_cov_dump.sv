// Coverage dump at the end of simulation

module nd_cov_dump;

  import "DPI-C" function void nd_cov_write();

  final nd_cov_write();

endmodule
