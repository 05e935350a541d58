rtl/cvt_pkg.sv
rtl/cvt_lsu_pkg.sv
rtl/cvt_lsu_agu_setup.sv
rtl/cvt_lsu_agu.sv
dv/lsu_agu/tb_lsu_agu.sv
