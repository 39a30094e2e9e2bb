# Sign-off figures of the routed layout

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Count the cells that are not physical only
set physical [find_physical_only_masters]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "== cells\n$cells"
puts $report "== area\n[format %.1f $area]"

# Count the signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "== unrouted nets\n$unrouted"

# Report the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst none
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path_end slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    puts $report "== $check slack $corner\n$worst"
  }
}

# List the failing setup endpoints of each corner, worst first
foreach corner $::env(CORNERS) {
  set failing [find_timing_paths -path_delay max -corner $corner -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  set total 0.0
  foreach path_end $failing {
    set total [expr {$total + [get_property $path_end slack]}]
  }
  puts $report "== failing setup endpoints $corner\n[llength $failing]"
  puts $report "== total negative setup slack $corner\n[format %.1f $total]"
  puts $report "== worst setup paths $corner"
  foreach path_end [lrange $failing 0 19] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $report "[format %9.1f [get_property $path_end slack]]  $start -> $end"
  }
}
close $report
