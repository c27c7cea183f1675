# Tag and directory arrays in four rows of nine, pins to the left
#
# These macros carry all of their pins on M4 along one long edge. Placed side by side two microns
# apart, as the macro placer left them, the pins faced the back of the next macro and the router
# could not reach them. We place them by hand so that every pin edge faces a channel of standard
# cells, and leave the data arrays to the macro placer.
#
# The pins are 24 nm squares at the very edge, and the macro's own M4 supply rails start 24 nm
# behind them, closer than the 72 nm that wide M4 needs. Where an M5 track ran over the pin column
# the router dropped a via onto every pin, whose M4 pad reached the rails and whose M5 stubs
# collided along that one track. Those three columns held about 3,800 of the 4,000 faults of the
# earlier layouts. The column pitch is therefore a whole number of M5 pitches, so that every pin
# edge sits 32 nm past an M5 track (the columns placed that way had the fewest faults), and an M5
# blockage in front of each pin edge makes the router leave the pins on M4 before it climbs.

set column_pitch 22.08
set row_pitch 38.0
set left 322.016
set bottom 388.2
set columns 9

# M5 blockage in front of the pins, from 250 nm outside the edge to the start of the macro's M4
# blockage
set pin_keepout_outside 0.25
set pin_keepout_inside 0.1

set regfiles {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getName] == "fakeregfile_128x64" } {
    lappend regfiles [$inst getName]
  }
}
set regfiles [lsort -dictionary $regfiles]
if { [llength $regfiles] != 36 } {
  error "expected 36 tag and directory macros, found [llength $regfiles]"
}

set index 0
foreach name $regfiles {
  set x [expr { $left + ($index % $columns) * $column_pitch }]
  set y [expr { $bottom + ($index / $columns) * $row_pitch }]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}

# Pin edge blockages
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m5 [[$block getTech] findLayer M5]
foreach name $regfiles {
  set box [[$block findInst $name] getBBox]
  odb::dbObstruction_create $block $m5 \
    [expr { [$box xMin] - round($pin_keepout_outside * $dbu) }] [$box yMin] \
    [expr { [$box xMin] + round($pin_keepout_inside * $dbu) }] [$box yMax]
}
