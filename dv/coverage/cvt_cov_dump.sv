module cvt_cov_dump;
  import "DPI-C" context function void cvt_cov_write();

  // the C++ harness builds a fresh model per test and never writes coverage itself
  final cvt_cov_write();
endmodule

bind cvt_tb_top cvt_cov_dump u_cov_dump ();
