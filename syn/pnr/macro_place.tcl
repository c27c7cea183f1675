# Tag and directory arrays in four rows of nine, pins to the left
#
# These macros carry all of their pins on M4 along one long edge. Placed side by side two microns
# apart, as the macro placer left them, the pins faced the back of the next macro and the router
# could not reach them. We place them by hand so that every pin edge faces a channel of standard
# cells, and leave the data arrays to the macro placer.

set column_pitch 22.0
set row_pitch 38.0
set left 322.0
set bottom 388.2
set columns 9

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
