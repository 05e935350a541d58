[gold]
read_slang gold/cvt_pkg.sv gold/cvt_fault_lane.sv --top cvt_fault_lane
prep -top cvt_fault_lane

[gate]
read_slang tree/rtl/cvt_pkg.sv tree/rtl/cvt_fault_lane.sv --top cvt_fault_lane
prep -top cvt_fault_lane

[match *]
gold-nomatch *_xlate*
gate-nomatch *_xlate*

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
