rtl/cvt_pkg.sv
rtl/cvt_lsu_pkg.sv
rtl/cvt_lsu_store.sv
dv/lsu_store/tb_lsu_store.sv
