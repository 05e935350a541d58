[gold]
read_slang gold/cvt_pkg.sv gold/cvt_lsu_pkg.sv gold/cvt_lsu_issue_group.sv --top cvt_lsu_issue_group
prep -top cvt_lsu_issue_group

[gate]
read_slang tree/rtl/cvt_pkg.sv tree/rtl/cvt_lsu_pkg.sv tree/rtl/cvt_lsu_issue_group.sv --top cvt_lsu_issue_group
prep -top cvt_lsu_issue_group

[strategy sat]
use sat
depth 1
