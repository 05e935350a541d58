`verilator_config

// the walker alone calls none of the package's translation helpers, which other units use
lint_off -rule UNUSEDSIGNAL -file "*/cvt_pkg.sv" -match "*function variable*"
