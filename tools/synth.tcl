set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

proc read_file_list {path} {
  set files {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $handle
  return $files
}

# libraries, cells first since the first one sets the units
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_lef $::env(SYN_LEFS)
set_dont_use -quiet $::env(SYN_DONT_USE)
set_thread_count $::env(SYN_THREADS)

# design
set_design_rules -same_polarity
set_reset_inputs rst_ni
read_rtl -top $top -ignore_assertions [read_file_list $::env(SYN_FILES)]

# the reset net is unbuffered until placement, so only data pins are timed here
set syn_unplaced 1
read_sdc $::env(SYN_SDC)

# extra options of synthesize, such as effort and goal, empty for the release build
set options {}
if {[info exists ::env(SYN_OPTIONS)]} {
  set options $::env(SYN_OPTIONS)
}
synthesize {*}$options -stages $out/stages

write_netlist $out/$top.v

# reports
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -digits 1 > $out/slack.rpt
report_checks -path_count 5 -digits 1 > $out/paths.rpt
report_checks -path_count 5 -format end -digits 1 > $out/paths_end.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 5 > $out/estimate.rpt

