rtl/cvt_pkg.sv
rtl/cvt_lsu_pkg.sv
rtl/cvt_lsu_queue_tval.sv
rtl/cvt_lsu_queue.sv
dv/lsu_queue/tb_lsu_queue.sv
