# Figures of the routed block for the report check, one "name value" per line

set figures [open $::env(REPORTS_DIR)/signoff_figures.rpt w]

# Slack at each corner, recovery and removal checks included
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    puts $figures "worst_slack $corner $check [format %.3f [worst_slack $min_max -corner $corner]]"
    puts $figures "total_negative_slack $corner $check\
      [format %.3f [total_negative_slack $min_max -corner $corner]]"
  }
}

# Cells with a function, and their area
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures "cell_area_um2 [format %.1f $area]"
set die [$block getDieArea]
puts $figures "die_area_um2 [format %.1f [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]]"

# Signal nets with two pins or more, and those among them with no wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets $unrouted_nets"

close $figures
