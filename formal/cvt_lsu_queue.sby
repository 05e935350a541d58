[tasks]
prove default
cover

[options]
prove:
mode prove
depth 4
cover:
mode cover
depth 12
--

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_lsu_queue_formal cvt_pkg.sv cvt_lsu_pkg.sv cvt_lsu_queue_tval.sv cvt_lsu_queue.sv cvt_lsu_queue_props.sv cvt_lsu_queue_formal.sv
prep -top cvt_lsu_queue_formal
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_lsu_pkg.sv
../rtl/cvt_lsu_queue_tval.sv
../rtl/cvt_lsu_queue.sv
cvt_lsu_queue_props.sv
cvt_lsu_queue_formal.sv
