`verilator_config

// the package holds encodings and helpers for every unit, and no one build reads them all
lint_off -rule UNUSEDPARAM -file "*/cvt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cvt_lsu_pkg.sv"

// xlate_ppn takes a whole translation and reads only its PPN and page size
lint_off -rule UNUSEDSIGNAL -file "*/cvt_pkg.sv" -match "*function variable*'x'*"
