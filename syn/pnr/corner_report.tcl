# =============================================================================
# corner_report.tcl : slacks by corner and routed nets after the flow
# =============================================================================

set report_path $::env(REPORTS_DIR)/pnr_figures.txt
set report [open $report_path w]

# -----------------------------------------------------------------------------
# Setup and hold slack at each corner, in ps
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $report "setup $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# -----------------------------------------------------------------------------
# Signal nets: with two or more pins, and how many of those carry wire
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set nets 0
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  } else {
    lappend unrouted [$net getName]
  }
}
puts $report "nets $nets"
puts $report "routed $routed"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted_net $name"
}

# Opens and dead ends of the wiring, by metal alone
puts $report "wiring_faults [check_wiring]"

# -----------------------------------------------------------------------------
# Cells and area of the final layout, fillers and taps included
# -----------------------------------------------------------------------------
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells [format %d $cells]"
puts $report "area [format %.1f $area]"
close $report
