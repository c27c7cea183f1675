# Back to the constraints' own port timing before detailed routing
#
# This takes away the output hold margin of port_hold_margin.tcl and the port clock latency of
# port_clock_follow.tcl.
source [file join [file dirname [info script]] port_clock.tcl]

set port [port_clock]
foreach clock [real_clocks] {
  unset_clock_uncertainty -hold -from $clock -to $port
}
set_clock_latency -source [constraints_latency] $port
