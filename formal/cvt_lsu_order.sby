[tasks]
prove default
cover

[options]
prove:
mode prove
depth 10
cover:
mode cover
depth 12
--

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_lsu_order_formal cvt_pkg.sv cvt_lsu_pkg.sv cvt_lsu_queue_tval.sv cvt_lsu_queue.sv cvt_lsu_store.sv cvt_lsu_order_props.sv cvt_lsu_order_formal.sv
prep -top cvt_lsu_order_formal
flatten
opt -fast
select -set coi t:$check %ci*
delete t:* @coi %d
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_lsu_pkg.sv
../rtl/cvt_lsu_queue_tval.sv
../rtl/cvt_lsu_queue.sv
../rtl/cvt_lsu_store.sv
cvt_lsu_order_props.sv
cvt_lsu_order_formal.sv
