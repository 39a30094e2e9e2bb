# Macro placement of the walk cache

# Keep the payload macros off the die edges, where their pin edge met the
# port pins and routing to those pins ran short of tracks. The macros stand in
# one column right of the centre, turned so that their pins face the core.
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

# Stack them, pins to the left, with 10 um between them
set x [expr {$core_lx + 0.65 * ($core_ux - $core_lx)}]
set y [expr {($core_ly + $core_uy - $column_height) / 2.0}]
foreach inst $macros {
  puts "place_macros: [$inst getName] at $x $y"
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + [[$inst getMaster] getHeight] / double($dbu) + 10.0}]
}
