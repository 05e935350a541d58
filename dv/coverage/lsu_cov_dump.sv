module lsu_cov_dump;
  import "DPI-C" context function void cvt_cov_write();

  final cvt_cov_write();
endmodule

bind lsu_tb_top lsu_cov_dump u_cov_dump ();
