# Sign-off figures of the routed slice, one "name value" line each, read by scripts/pnr_figures.py

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]

proc figure { out name value } {
  puts $out "$name $value"
}

figure $out period_ps [format %.0f [get_property [get_clocks clk] period]]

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

close $out
puts "Sign-off figures written to $report_file"
