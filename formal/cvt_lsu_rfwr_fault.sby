[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS --unroll-limit 100000 --blackboxed-module cvt_lsu_load_unpack -G FaultRule=1 --top cvt_lsu_rfwr_formal cvt_pkg.sv cvt_lsu_pkg.sv cvt_lsu_queue_tval.sv cvt_lsu_queue.sv cvt_lsu_load_unpack.sv cvt_lsu_load_rfwr.sv cvt_lsu_load.sv cvt_lsu_rfwr_props.sv cvt_lsu_rfwr_fault_props.sv cvt_lsu_rfwr_formal.sv
prep -top cvt_lsu_rfwr_formal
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
../rtl/cvt_lsu_load_unpack.sv
../rtl/cvt_lsu_load_rfwr.sv
../rtl/cvt_lsu_load.sv
cvt_lsu_rfwr_props.sv
cvt_lsu_rfwr_fault_props.sv
cvt_lsu_rfwr_formal.sv
