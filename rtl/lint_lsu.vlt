`verilator_config

// the package holds encodings and helpers for every unit, and no one build reads them all
lint_off -rule UNUSEDPARAM -file "*/cvt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cvt_lsu_pkg.sv"

// xlate_ppn takes a whole translation and reads only its PPN and page size
lint_off -rule UNUSEDSIGNAL -file "*/cvt_pkg.sv" -match "*function variable*'x'*"

// a configuration with fewer load identifiers keeps the five-bit identifier field, and the
// load path's assertions index its smaller table with the whole field behind a range check
lint_off -rule WIDTHTRUNC -file "*/cvt_lsu_load.sv" -match "Bit extraction of var*requires * bit index, not 5 bits*"
// with one index register the credit count is one bit wide, so its bound holds by width
lint_off -rule CMPCONST -file "*/cvt_lsu_operand.sv" -match "Comparison is constant due to limited range*"
