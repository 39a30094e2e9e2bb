# Macro placement of the walk cache

# Keep the payload macros off the die edges, where their pin edge met the
# port pins and routing to those pins ran short of tracks. The macros stand in
# one column right of the centre, unturned, so that their pins face the core.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Find the macros
set macros {}
set column_height 0.0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
    set column_height [expr {$column_height + [[$inst getMaster] getHeight] / double($dbu) + 10.0}]
  }
}

# Put the pin edge 17 nm right of an M5 track, between two tracks. With an M5
# track over the M4 pins, the router left spacing and end-of-line violations
# along the whole pin edge.
set m5_tracks [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set m5_x [$m5_tracks getGridX]
set m5_first [expr {[lindex $m5_x 0] / double($dbu)}]
set m5_pitch [expr {([lindex $m5_x 1] - [lindex $m5_x 0]) / double($dbu)}]
set x [expr {$core_lx + 0.65 * ($core_ux - $core_lx)}]
set x [expr {$m5_first + floor(($x - $m5_first) / $m5_pitch) * $m5_pitch + 0.017}]

# Stack them with 10 um between them
set y [expr {($core_ly + $core_uy - $column_height) / 2.0}]
foreach inst $macros {
  puts "place_macros: [$inst getName] at $x $y"
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + [[$inst getMaster] getHeight] / double($dbu) + 10.0}]
}
