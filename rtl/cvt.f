rtl/cvt_pkg.sv
rtl/cvt_ram_1rw.sv
rtl/cvt_ram_1r1w.sv
rtl/cvt_ctx_fence.sv
rtl/cvt_elem_frontend.sv
rtl/cvt_vtlb.sv
rtl/cvt_stlb.sv
rtl/cvt_miss_tracker.sv
rtl/cvt_page_walker_check.sv
rtl/cvt_page_walker_cache.sv
rtl/cvt_page_walker.sv
rtl/cvt_fault_slots.sv
rtl/cvt_fault_lane.sv
rtl/cvt_fault_unit.sv
rtl/cvt_top.sv
