# Full-size synthesis of the slice at the slow corner (gatesyn), as the flags of tools.mk gave it,
# with the estimate's paths of every kind and the reasons for register bits without a flip-flop.
#
# Words: top, output folder, threads, SDC, RTL file list, then the Liberty files. SYNTH_FIGURES in
# the environment, where set, replaces figures of the layout estimate (help set_layout_estimate),
# for example 'aim 0.946' to build for a period 100 ps short of the clock.
lassign $argv top out threads sdc rtl_list
set libs [lrange $argv 5 end]

foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_thread_count $threads

# The file list holds one source a line
set files {}
set list [open $rtl_list r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $list
read_rtl -top $top {*}$files
read_sdc $sdc
if {[info exists ::env(SYNTH_FIGURES)] && $::env(SYNTH_FIGURES) ne ""} {
  set_layout_estimate -figures $::env(SYNTH_FIGURES)
}

synthesize -removed $out/$top.removed
report_cell_usage > $out/$top.stat
report_estimate -path_count 4 > $out/$top.estimate
write_netlist $out/$top.v
