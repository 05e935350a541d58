rtl/cvt_pkg.sv
rtl/cvt_lsu_pkg.sv
rtl/cvt_lsu_buf_bank.sv
rtl/cvt_lsu_databuf.sv
rtl/cvt_lsu_queue_tval.sv
rtl/cvt_lsu_queue.sv
rtl/cvt_lsu_operand.sv
rtl/cvt_lsu_agu_setup.sv
rtl/cvt_lsu_agu.sv
rtl/cvt_lsu_issue_ends.sv
rtl/cvt_lsu_issue_group.sv
rtl/cvt_lsu_issue_line.sv
rtl/cvt_lsu_issue_replay.sv
rtl/cvt_lsu_issue_complete.sv
rtl/cvt_lsu_issue.sv
rtl/cvt_lsu_store.sv
rtl/cvt_lsu_load_unpack.sv
rtl/cvt_lsu_load_rfwr.sv
rtl/cvt_lsu_load.sv
rtl/cvt_lsu_top.sv
