# LAYOUT SUMMARY
# One line a figure, read by scripts/layout_report.py. Slacks come from the
# extracted parasitics of the final report, per corner.
set summary [open [file join $::env(REPORTS_DIR) layout_summary.rpt] w]

foreach corner $::env(CORNERS) {
  puts $summary [format "setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Violations left by the detailed router
set drc_report [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  puts $summary "drc_violations $violations"
}

# Signal nets with two pins or more and no wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted"

# Cells and area without fillers and taps
set physical [dict create]
foreach name [find_physical_only_masters] {
  dict set physical $name 1
}
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "cell_area_um2 %.1f" $area]
puts $summary [format "die_area_um2 %.1f" $die_area]
close $summary
