set clock_period 3000
set input_max 600
set input_min 60
set output_max 600
set output_min 100
set io_latency 300

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The ports are timed against a virtual clock that arrives with the tree's
# insertion delay, as for the translation unit, because the neighbouring blocks
# hang off the same tree. The latency is the slow corner's.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# tree estimate until layout
set_clock_latency $io_latency [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# port budgets
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Reset recovery and removal are left to the layout, because the reset net has
# no buffer tree before placement.
if {[info exists ::syn_unplaced] && $::syn_unplaced} {
  set_false_path -from [get_ports rst_ni]
}
