# Extra hold margin at the output ports while the clock tree and global routing repair timing
#
# The port clock is ideal, so an output's hold check at BC depends on the absolute latency of our
# tree there, and not only on skew as between registers. The estimated clock wires of these steps
# are slower than the extracted routed ones, and the routed outputs lost up to 41 ps of BC hold
# against the estimate, and more than 60 ps once the slice had grown by the DMA port's buffers. The
# repair therefore sees 80 ps more hold uncertainty from our clock to the port clock.
# port_clock_follow.tcl trades part of it for the port clock's shift after the clock tree, and
# port_hold_margin_end.tcl takes it away before detailed routing, so sign-off times the
# constraints as written.
source [file join [file dirname [info script]] port_clock.tcl]

set port [port_clock]
foreach clock [real_clocks] {
  set_clock_uncertainty -hold -from $clock -to $port $output_hold_uncertainty
}
