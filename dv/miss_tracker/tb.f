rtl/cvt_pkg.sv
rtl/cvt_miss_tracker.sv
dv/miss_tracker/trk_model_pkg.sv
dv/miss_tracker/tb_miss_tracker.sv
