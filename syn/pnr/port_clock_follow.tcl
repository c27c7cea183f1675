# Port clock at the estimated tree for the repair after global routing
#
# We set the port clock's latency to the mean WC latency of our registers as the clock tree step
# estimates it. The port clock stands for the neighbour's flops at the end of the same tile tree,
# but the constraints give it the routed tree's latency, and the estimated clock wires are slower
# than the routed ones. Left at the constraints' figure, the port clock ran 100 to 140 ps ahead of
# the tree that global routing estimated, so the short paths from the input ports into registers
# (the request queue of the ingress and its first-flit register take the port through one mux)
# seemed to miss WC hold. The repair put most of its 10,330 hold buffers on them, none of which the
# routed layout needed, and 18 of them ended up on the worst setup path of the slice.
#
# The output hold margin of port_hold_margin.tcl shrinks by the same shift, so the outputs' hold
# checks stay as the clock tree step had them. port_hold_margin_end.tcl puts the constraints back
# before detailed routing.
source [file join [file dirname [info script]] port_clock.tcl]

set port [port_clock]
set tree_mean [register_latency_mean]
set shift [expr { $tree_mean - [constraints_latency] }]
set uncertainty [expr { max(0.0, $output_hold_uncertainty - $shift) }]

set_clock_latency -source $tree_mean $port
foreach clock [real_clocks] {
  set_clock_uncertainty -hold -from $clock -to $port $uncertainty
}
puts [format "Port clock latency %.1f ps, the estimated tree's mean (%+.1f ps), output hold uncertainty %.1f ps" \
  $tree_mean $shift $uncertainty]
