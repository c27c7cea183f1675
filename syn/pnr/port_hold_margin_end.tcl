# Back to the constraints' own hold uncertainty at the output ports (see port_hold_margin.tcl)
foreach clock [all_clocks] {
  foreach port_clock [all_clocks] {
    if { ![get_property $clock is_virtual] && [get_property $port_clock is_virtual] } {
      unset_clock_uncertainty -hold -from $clock -to $port_clock
    }
  }
}
