[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_page_walker_formal cvt_pkg.sv cvt_page_walker_check.sv cvt_page_walker_cache.sv cvt_page_walker.sv cvt_page_walker_props.sv cvt_page_walker_formal.sv
prep -top cvt_page_walker_formal
memory_map
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_page_walker_check.sv
../rtl/cvt_page_walker_cache.sv
../rtl/cvt_page_walker.sv
cvt_page_walker_props.sv
cvt_page_walker_formal.sv
