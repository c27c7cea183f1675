# Felling-L2 timing constraints: one clock at 533 MHz for the slice and all its ports

set clock_period 1876
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The slice id is a static strap
set_false_path -from [get_ports {i_slice_id[*]}]
