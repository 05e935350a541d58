[options]
# unbounded; the acknowledge bound (300 cycles) is a parameter of the checker
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cvt_ctx_fence_formal cvt_pkg.sv cvt_ctx_fence.sv cvt_ctx_fence_props.sv cvt_ctx_fence_formal.sv
prep -top cvt_ctx_fence_formal
memory_map
opt -fast

[files]
../rtl/cvt_pkg.sv
../rtl/cvt_ctx_fence.sv
cvt_ctx_fence_props.sv
cvt_ctx_fence_formal.sv
