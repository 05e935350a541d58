source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "layout unrouted nets $unrouted"
report_design_area

# insertion delay of the built tree, rising edge, earliest and latest sink
foreach corner $::env(CORNERS) {
  with_output_to_variable latency { report_clock_latency -clock clk -corner $corner -digits 1 }
  set rise [lindex [split [string map {"fall -> fall" "\x01"} $latency] "\x01"] 0]
  if {![regexp {\n\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\n} $rise -> early late]} {
    error "no clock latency at $corner"
  }
  puts "layout $corner clock insertion $early to $late ps"
}

foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    puts [format "layout %s %s worst slack %.1f ps" $corner $check [worst_slack $flag -corner $corner]]
  }
}
