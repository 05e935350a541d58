[gold]
read_slang gold/cvt_pkg.sv gold/cvt_page_walker_check.sv --top cvt_page_walker_check
prep -top cvt_page_walker_check

[gate]
read_slang tree/rtl/cvt_pkg.sv tree/rtl/cvt_page_walker_check.sv --top cvt_page_walker_check
prep -top cvt_page_walker_check

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
