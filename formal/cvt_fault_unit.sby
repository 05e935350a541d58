[tasks]
prove default
cover

[options]
prove:
mode prove
depth 8
cover:
mode cover
depth 12
--

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_fault_unit_formal cvt_pkg.sv cvt_ram_1r1w.sv cvt_fault_slots.sv cvt_fault_lane.sv cvt_fault_unit.sv cvt_fault_unit_props.sv cvt_fault_unit_formal.sv
prep -top cvt_fault_unit_formal
memory_map
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_ram_1r1w.sv
../rtl/cvt_fault_slots.sv
../rtl/cvt_fault_lane.sv
../rtl/cvt_fault_unit.sv
cvt_fault_unit_props.sv
cvt_fault_unit_formal.sv
