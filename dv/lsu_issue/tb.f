rtl/cvt_pkg.sv
rtl/cvt_lsu_pkg.sv
rtl/cvt_lsu_issue_ends.sv
rtl/cvt_lsu_issue_group.sv
rtl/cvt_lsu_issue_line.sv
rtl/cvt_lsu_issue_replay.sv
rtl/cvt_lsu_issue_complete.sv
rtl/cvt_lsu_issue.sv
dv/lsu_issue/tb_lsu_issue.sv
