rtl/cvt_pkg.sv
rtl/cvt_ram_1r1w.sv
rtl/cvt_fault_lane.sv
rtl/cvt_fault_slots.sv
rtl/cvt_fault_unit.sv
dv/fault_unit/tb_fault_unit.sv
