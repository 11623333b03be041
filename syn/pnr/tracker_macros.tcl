# =============================================================================
# tracker_macros.tcl : line RAM macros of the request tracker in two rows
# =============================================================================

# Every macro has all of its signal pins on its left edge, so the macros are
# set side by side along the top and bottom edges of the core, each with its
# pins towards a channel of its own. Each row is spread evenly over the core
# width, with the first channel left of the first macro.

set tracker_rows {
  top    {u_miss.u_grant.g_line_column u_miss.u_evict.u_data_ram}
  bottom {u_miss.u_copies.u_data_ram u_home.u_out.u_lines}
}

# Distance of each row from its core edge, in microns
set tracker_row_inset 4.0

# -----------------------------------------------------------------------------
# Macros under one instance path, in the order of their generate indices
# -----------------------------------------------------------------------------
# The grant stage's line RAM is one RAM a column, so its two banks of each
# column come out side by side.
proc tracker_ram_macros { block prefix } {
  set found {}
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    set name [$inst getName]
    if { [string first $prefix $name] != 0 } {
      continue
    }
    set key [regexp -all -inline {\d+} $name]
    lappend found [list $key $inst]
  }
  if { $found eq {} } {
    error "tracker_macros: no macros under $prefix"
  }
  return [lmap entry [lsort -dictionary -index 0 $found] { lindex $entry 1 }]
}

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set core [$block getCoreArea]
set placed 0

foreach {edge rams} $tracker_rows {
  set macros {}
  foreach ram $rams {
    lappend macros {*}[tracker_ram_macros $block $ram]
  }

  set count [llength $macros]
  set width [ord::dbu_to_microns [[[lindex $macros 0] getMaster] getWidth]]
  set height [ord::dbu_to_microns [[[lindex $macros 0] getMaster] getHeight]]
  set left [ord::dbu_to_microns [$core xMin]]
  set pitch [expr { ([ord::dbu_to_microns [$core dx]] - 1.0) / $count }]
  set channel [expr { $pitch - $width }]
  if { $edge eq "top" } {
    set y [expr { [ord::dbu_to_microns [$core yMax]] - $tracker_row_inset - $height }]
  } else {
    set y [expr { [ord::dbu_to_microns [$core yMin]] + $tracker_row_inset }]
  }

  set index 0
  foreach inst $macros {
    set x [expr { $left + $channel + $index * $pitch }]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    $inst setPlacementStatus LOCKED
    incr index
    incr placed
  }
  puts "tracker_macros: $count macros along the $edge edge,\
    [format %.2f $channel] um channels"
}
puts "tracker_macros: $placed macros placed"
