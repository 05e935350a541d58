set clock_period 3000
set input_max 600
set input_min 60
set output_max 600
set output_min 100
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# The blocks around this one hang off the same clock tree, so the port budgets count
# from the clock at a register of this block, as built at each corner. Before the tree
# exists every register clock arrives at the edge, as does the reference.
if {[info exists ::syn_unplaced] && $::syn_unplaced} {
  set_clock_latency 0 [get_clocks clk]
  set port_clock [list -clock clk]
} else {
  set reference [get_pins -quiet {u_elem_frontend.e0_valid_q*/CLK}]
  if {[llength $reference] != 1} {
    error "port reference register not found"
  }
  set port_clock [list -clock clk -reference_pin $reference]
}

# port budgets
set_input_delay -max $input_max {*}$port_clock $data_inputs
set_input_delay -min $input_min {*}$port_clock $data_inputs
set_output_delay -max $output_max {*}$port_clock [all_outputs]
set_output_delay -min $output_min {*}$port_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# The reset net has no buffer tree before placement, so its recovery and removal
# checks are left to the layout, where the tree is built.
if {[info exists ::syn_unplaced] && $::syn_unplaced} {
  set_false_path -from [get_ports rst_ni]
}
