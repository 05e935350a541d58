[options]
mode cover
depth 19

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_fence_fill_formal cvt_pkg.sv cvt_ram_1rw.sv cvt_ctx_fence.sv cvt_vtlb.sv cvt_stlb.sv cvt_miss_tracker.sv cvt_page_walker_check.sv cvt_page_walker_cache.sv cvt_page_walker.sv cvt_fence_fill_props.sv cvt_fence_fill_formal.sv
prep -top cvt_fence_fill_formal
memory_map
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_ram_1rw.sv
../rtl/cvt_ctx_fence.sv
../rtl/cvt_vtlb.sv
../rtl/cvt_stlb.sv
../rtl/cvt_miss_tracker.sv
../rtl/cvt_page_walker_check.sv
../rtl/cvt_page_walker_cache.sv
../rtl/cvt_page_walker.sv
cvt_fence_fill_props.sv
cvt_fence_fill_formal.sv
