# Figures of the routed block for the report check, one "name value" per line

set figures [open $::env(REPORTS_DIR)/signoff_figures.rpt w]

# Slack at each corner, recovery and removal checks included
set ::sta_recovery_removal_checks_enabled 1
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    puts $figures "worst_slack $corner $check [format %.3f [worst_slack $min_max -corner $corner]]"
    puts $figures "total_negative_slack $corner $check\
      [format %.3f [total_negative_slack $min_max -corner $corner]]"
  }
}

# Recovery and removal alone, one path per reset pin. The count of checked pins
# goes out too, and no slack where there is none, so that an exception that cuts
# these checks fails the report check instead of passing it.
set path_limit [expr {max(1, [llength [all_registers -async_pins]])}]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $min_max -corner $corner \
      -group_path_count $path_limit -endpoint_path_count 1]
    set pins [dict create]
    set total 0.0
    foreach end $ends {
      dict set pins [get_full_name [get_property $end endpoint]] 1
      set slack [get_property $end slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    puts $figures "checked_pins $corner $check [dict size $pins]"
    if {[llength $ends] > 0} {
      puts $figures "worst_slack $corner $check [format %.3f [get_property [lindex $ends 0] slack]]"
      puts $figures "total_negative_slack $corner $check [format %.3f $total]"
    }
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
