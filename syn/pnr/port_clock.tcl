# Port clock procedures shared by the repair hooks

# Hold uncertainty from our clock to the port clock from the clock tree to global routing, 80 ps
# above the constraints' own (port_hold_margin.tcl says why)
set output_hold_uncertainty 100

proc port_clock { } {
  foreach clock [all_clocks] {
    if { [get_property $clock is_virtual] } {
      return $clock
    }
  }
  error "no virtual clock of the ports"
}

proc real_clocks { } {
  set clocks {}
  foreach clock [all_clocks] {
    if { ![get_property $clock is_virtual] } {
      lappend clocks $clock
    }
  }
  return $clocks
}

# The port clock latency that the constraints give, read from their tree_latency, because the flow
# keeps no path to the constraints after synthesis and the timer cannot be asked for a latency
proc constraints_latency { } {
  set path $::env(PORT_TIMING_SDC)
  set sdc_file [open $path]
  set found [regexp -all -inline -line {^set tree_latency ([0-9.]+)\s*$} [read $sdc_file]]
  close $sdc_file
  if { [llength $found] != 2 } {
    error "$path sets tree_latency [expr { [llength $found] / 2 }] times, not once"
  }
  return [lindex $found 1]
}

# Mean clock arrival at the register and macro clock pins, at the slow corner
proc register_latency_mean { } {
  set latencies {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if { $arrival != "" } {
      lappend latencies $arrival
    }
  }
  if { [llength $latencies] == 0 } {
    error "no clock arrival at any register"
  }
  return [expr { [tcl::mathop::+ {*}$latencies] / [llength $latencies] }]
}
