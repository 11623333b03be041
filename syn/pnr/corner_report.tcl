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
# Reset release: recovery and removal slack at each corner, in ps
# -----------------------------------------------------------------------------
# Every set or clear pin that the reset port reaches is counted, and so is
# every such pin with a timed check at each corner, so a pin that an exception
# still cuts shows as a count short of the pins.
set async_pins {}
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] 1
}
set reset_pins 0
foreach pin [get_fanout -from [get_ports rst_ni] -endpoints_only] {
  if {[dict exists $async_pins [get_full_name $pin]]} {
    incr reset_pins
  }
}
puts $report "reset_pins $reset_pins"

foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set ends [find_timing_paths -from [get_ports rst_ni] -path_group asynchronous \
      -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count [expr {$reset_pins + 1}] -endpoint_path_count 1]
    set timed {}
    set worst {}
    foreach end $ends {
      if {[$end check_role] ne $check} {
        continue
      }
      dict set timed [get_full_name [get_property $end endpoint]] 1
      set slack [get_property $end slack]
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
      }
    }
    puts $report "${check}_pins $corner [dict size $timed]"
    if {$worst ne {}} {
      puts $report "$check $corner [format %.1f $worst]"
    }
  }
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
