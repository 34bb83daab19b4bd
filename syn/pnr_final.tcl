# Figures of the routed design for syn/pnr_check.py, one line each
set summary [open $::env(REPORTS_DIR)/pnr_summary.rpt w]
puts $summary "pnr_summary $::env(DESIGN_NAME)"

# Worst slack of each corner in ps, the Liberty unit
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [expr { [sta::worst_slack_scene $corner $min_max] * 1e12 }]
    puts $summary "$check $corner [format %.1f $slack]"
  }
}

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" && [$net getSigType] != "CLOCK" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"

set instances 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  incr instances
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
puts $summary "cells $instances"
puts $summary "area [format %.1f [expr { $area / $dbu / $dbu }]]"
puts $summary "pnr_summary end"
close $summary
