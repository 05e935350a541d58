[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_miss_tracker_formal cvt_pkg.sv cvt_miss_tracker.sv cvt_miss_tracker_props.sv cvt_credit_props.sv cvt_miss_tracker_formal.sv
prep -top cvt_miss_tracker_formal
memory_map
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_miss_tracker.sv
cvt_miss_tracker_props.sv
cvt_credit_props.sv
cvt_miss_tracker_formal.sv
