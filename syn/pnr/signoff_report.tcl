# Sign-off figures of the routed slice, one "name value" line each, read by scripts/pnr_figures.py

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]

proc figure { out name value } {
  puts $out "$name $value"
}

# The real clock, the one with a source, and the virtual clock of the ports
set real_clocks {}
set port_clocks {}
foreach clock [all_clocks] {
  if { [get_property $clock is_virtual] } {
    lappend port_clocks $clock
  } else {
    lappend real_clocks $clock
  }
}
if { [llength $real_clocks] != 1 } {
  error "expected one clock with a source, found [llength $real_clocks]"
}
if { [llength $port_clocks] != 1 } {
  error "expected one virtual clock of the ports, found [llength $port_clocks]"
}
set clock [lindex $real_clocks 0]
figure $out period_ps [format %.0f [get_property $clock period]]

# Cells and area, fillers, taps and decaps left out
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" || [$master getType] == "CORE_SPACER" } {
    continue
  }
  if { [$master isBlock] } {
    incr macro_count
  } else {
    incr cell_count
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
set die [$block getDieArea]
figure $out cells $cell_count
figure $out macros $macro_count
figure $out cell_area_um2 [format %.1f $cell_area]
figure $out core_area_um2 [format %.1f $core_area]
figure $out die_um [format "%.2fx%.2f" [expr { double([$die dx]) / $dbu }] [expr { double([$die dy]) / $dbu }]]
figure $out utilization_percent [format %.1f [expr { 100.0 * $cell_area / $core_area }]]

# Worst slack and total negative slack per corner, in picoseconds
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set worst ""
    set total 0.0
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 100000 \
                    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack] {
      set slack [get_property $path slack]
      if { $worst == "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        set total [expr { $total + $slack }]
      }
    }
    if { $worst == "" } {
      error "no $kind path at corner $corner"
    }
    figure $out ${corner}_${kind}_worst_ps [format %.1f $worst]
    figure $out ${corner}_${kind}_tns_ps [format %.1f $total]
  }
}

# Path groups per corner: worst slack, total negative slack and failing ends. A path that starts
# or ends at a macro counts in the macro group only.
set macro_names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macro_names [$inst getName]
  }
}
set macro_cells [get_cells $macro_names]
set is_macro [dict create]
foreach name $macro_names {
  dict set is_macro $name 1
}
set register_cells {}
foreach cell [all_registers -cells] {
  if { ![dict exists $is_macro [get_full_name $cell]] } {
    lappend register_cells $cell
  }
}
set data_inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Worst path per end of one query, as end name to slack
proc end_slacks { corner delay args } {
  set slacks [dict create]
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1000000 \
                  -endpoint_path_count 1 -unique_paths_to_endpoint {*}$args] {
    set end [get_full_name [get_property $path endpoint]]
    set slack [get_property $path slack]
    if { ![dict exists $slacks $end] || $slack < [dict get $slacks $end] } {
      dict set slacks $end $slack
    }
  }
  return $slacks
}

proc group_figures { out corner kind group slacks } {
  set worst ""
  set total 0.0
  set failing 0
  dict for {end slack} $slacks {
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr { $total + $slack }]
      incr failing
    }
  }
  set prefix ${corner}_${kind}_${group}
  figure $out ${prefix}_ends [dict size $slacks]
  figure $out ${prefix}_worst_ps [expr { $worst == "" ? "none" : [format %.1f $worst] }]
  figure $out ${prefix}_tns_ps [format %.1f $total]
  figure $out ${prefix}_failing [format %d $failing]
}

foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    group_figures $out $corner $kind in2reg \
      [end_slacks $corner $delay -from $data_inputs -to $register_cells]
    group_figures $out $corner $kind reg2reg \
      [end_slacks $corner $delay -from $register_cells -to $register_cells]
    group_figures $out $corner $kind reg2out \
      [end_slacks $corner $delay -from $register_cells -to $outputs]
    group_figures $out $corner $kind in2out \
      [end_slacks $corner $delay -from $data_inputs -to $outputs]
    if { [llength $macro_names] > 0 } {
      set macro_slacks [end_slacks $corner $delay -from $macro_cells]
      dict for {end slack} [end_slacks $corner $delay -to $macro_cells] {
        if { ![dict exists $macro_slacks $end] || $slack < [dict get $macro_slacks $end] } {
          dict set macro_slacks $end $slack
        }
      }
    } else {
      set macro_slacks [dict create]
    }
    group_figures $out $corner $kind macro $macro_slacks
  }
}

# Clock tree: latency at the register and macro clock pins, late at WC and early at BC, and the
# worst skew between a launching and a capturing register
set latencies {}
set early_latencies {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if { $arrival != "" } {
    lappend latencies $arrival
    lappend early_latencies [get_property $pin arrival_min_rise]
  }
}
if { [llength $latencies] == 0 } {
  error "no clock arrival at any register"
}
set latency_mean [expr { [tcl::mathop::+ {*}$latencies] / [llength $latencies] }]
set early_mean [expr { [tcl::mathop::+ {*}$early_latencies] / [llength $early_latencies] }]
figure $out clock_sinks [llength $latencies]
figure $out clock_latency_min_ps [format %.1f [tcl::mathfunc::min {*}$latencies]]
figure $out clock_latency_mean_ps [format %.1f $latency_mean]
figure $out clock_latency_max_ps [format %.1f [tcl::mathfunc::max {*}$latencies]]
figure $out clock_skew_setup_ps [format %.1f [worst_clock_skew -setup]]
figure $out clock_skew_hold_ps [format %.1f [worst_clock_skew -hold]]
figure $out clock_latency_early_mean_ps [format %.1f $early_mean]

# Ports at BC against the fast tree. The port clock keeps the slow corner's tree latency at both
# corners, but at BC the neighbour's tree is as fast as ours. So we time the ports at BC once more
# with the port clock at the mean BC latency of our own registers.
set_clock_latency -source $early_mean [lindex $port_clocks 0]
foreach {kind delay} {setup max hold min} {
  group_figures $out BCport $kind in2reg \
    [end_slacks BC $delay -from $data_inputs -to $register_cells]
  group_figures $out BCport $kind reg2out \
    [end_slacks BC $delay -from $register_cells -to $outputs]
  group_figures $out BCport $kind in2out \
    [end_slacks BC $delay -from $data_inputs -to $outputs]
}

# Slew, capacitance and fanout limits, the output ports' limits among them
figure $out max_slew_violations [sta::max_slew_violation_count]
figure $out max_capacitance_violations [sta::max_capacitance_violation_count]
figure $out max_fanout_violations [sta::max_fanout_violation_count]

# Nets that carry signals but have no routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
figure $out unrouted_nets $unrouted

# Hold buffers by the register group of their final loads. The repair names its hold buffers
# hold<n>. From each one we follow the logic forward to the registers, macros and output ports it
# reaches, and count the buffer once, for the group that most of those ends belong to. A group is
# the instance path of a register without its own name, two levels deep at most.
set register_masters [dict create]
foreach cell $register_cells {
  dict set register_masters [get_property $cell ref_name] 1
}

proc end_group { inst_name } {
  set scope [lrange [split [string map {\\ ""} $inst_name] .] 0 end-1]
  if { [llength $scope] == 0 } {
    return top
  }
  return [join [lrange $scope 0 1] .]
}

set hold_groups [dict create]
set hold_total 0
foreach inst [$block getInsts] {
  if { ![regexp {^hold[0-9]+$} [$inst getName]] } {
    continue
  }
  incr hold_total
  set ends [dict create]
  set seen [dict create [$inst getName] 1]
  set pending [list $inst]
  while { [llength $pending] > 0 } {
    set current [lindex $pending end]
    set pending [lrange $pending 0 end-1]
    foreach iterm [$current getITerms] {
      if { [$iterm getIoType] != "OUTPUT" } {
        continue
      }
      set net [$iterm getNet]
      if { $net == "NULL" } {
        continue
      }
      foreach bterm [$net getBTerms] {
        if { [$bterm getIoType] == "OUTPUT" } {
          dict incr ends output_ports
        }
      }
      foreach load [$net getITerms] {
        if { [$load getIoType] != "INPUT" } {
          continue
        }
        set load_inst [$load getInst]
        set load_name [$load_inst getName]
        if { [dict exists $seen $load_name] } {
          continue
        }
        dict set seen $load_name 1
        set master [$load_inst getMaster]
        if { [$master isBlock] || [dict exists $register_masters [$master getName]] } {
          dict incr ends [end_group $load_name]
        } else {
          lappend pending $load_inst
        }
      }
    }
  }
  set group no_register
  set most 0
  dict for {name count} $ends {
    if { $count > $most } {
      set group $name
      set most $count
    }
  }
  dict incr hold_groups $group
}

set hold_file [open $::env(REPORTS_DIR)/6_hold_buffers.rpt w]
puts $hold_file "total $hold_total"
foreach {name count} [lsort -stride 2 -index 1 -integer -decreasing $hold_groups] {
  puts $hold_file "$name $count"
}
close $hold_file

close $out
puts "Sign-off figures written to $report_file"
