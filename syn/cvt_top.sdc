set clock_period 3000
set input_max 600
set input_min 60
set output_max 600
set output_min 100
set io_latency 300

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The blocks around this one sit on the same clock tree, so the port budgets count
# from a virtual clock that arrives with the tree's insertion delay. Against the
# ideal clock the minimum input delays gave hold repairs on every register. The
# latency is that of the slow corner, and the fast corner's shorter tree is covered
# by the minimum output delay.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# estimate of the tree until the layout builds it; a propagated clock replaces it
set_clock_latency $io_latency [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# port budgets
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# The reset net has no buffer tree before placement, so its recovery and removal
# checks are left to the layout, where the tree is built.
if {[info exists ::syn_unplaced] && $::syn_unplaced} {
  set_false_path -from [get_ports rst_ni]
}
