rtl/cvt_pkg.sv
rtl/cvt_ram_1rw.sv
rtl/cvt_stlb.sv
dv/stlb/tb_stlb.sv
