rtl/cvt_pkg.sv
rtl/cvt_lsu_pkg.sv
rtl/cvt_lsu_buf_bank.sv
rtl/cvt_lsu_databuf.sv
rtl/cvt_lsu_load_unpack.sv
rtl/cvt_lsu_load_rfwr.sv
rtl/cvt_lsu_load.sv
dv/lsu_load/tb_lsu_load.sv
