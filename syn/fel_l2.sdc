# Felling-L2 timing constraints: one clock at 533 MHz for the slice and all its ports

set clock_period 1876
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

# Insertion delay of the slice's clock tree. The port budgets are measured from the clock edge at
# the neighbouring unit's flops, which sit at the end of the same tile clock tree as our own, so
# the port delays count from a virtual clock that arrives this much after the source. Before the
# clock tree exists our registers get the same figure as an ideal latency, so both ends line up.
# After clock tree synthesis the registers see their real tree and the ports keep this estimate,
# except in the layout's repair after global routing, which times the ports against the tree as
# the clock tree step estimates it.
# The value follows the mean clock latency at the slow corner over the register and macro clock
# pins of the routed slice (make pnr, clock tree figures of the sign-off report), which the layout
# figures require within 50 ps of it. The tree's mean moves by tens of picoseconds from one layout
# to the next, so we keep a value near the middle of the recent layouts. It changes no budget,
# period or uncertainty. At BC the tree is about half as deep, so the sign-off report times the
# ports at BC a second time with the port clock at the BC mean.
set tree_latency 540

create_clock -name clk -period $clock_period [get_ports i_clk]
create_clock -name clk_port -period $clock_period
set_clock_latency $tree_latency [get_clocks clk]
set_clock_latency -source $tree_latency [get_clocks clk_port]
set_clock_uncertainty 20 [get_clocks {clk clk_port}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]

set_input_delay -clock clk_port -max $input_max $data_inputs
set_input_delay -clock clk_port -min $input_min $data_inputs
set_output_delay -clock clk_port -max $output_max [all_outputs]
set_output_delay -clock clk_port -min $output_min [all_outputs]

# Neighbour's drive and load
# Every input is driven by a two-finger buffer and every output sees about four buffer inputs
# and its wire. Outputs keep the library's own transition limit, which the neighbour's flops need.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
set_max_transition 320 [all_outputs]

# The slice id is a static strap
set_false_path -from [get_ports {i_slice_id[*]}]
