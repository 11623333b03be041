# =============================================================================
# macro_pin_tracks.tcl : keep vertical tracks off macro pin edges
# =============================================================================

# The RAM macros have their signal pins on M4 at one side edge, 24 nm from the
# ends of their own M4 supply straps. Where an M5 track crosses such a pin,
# the router can drop a via into it, and the via's M4 enclosure then breaks
# the spacing, end-of-line and corner rules against those straps. Each macro
# is therefore moved sideways by at most half an M5 pitch, so that its edge
# pins lie midway between two M5 tracks and are reached by M4 wire alone.

# -----------------------------------------------------------------------------
# Sideways shift of one macro, in database units
# -----------------------------------------------------------------------------
proc macro_pin_shift { inst } {
  set block [ord::get_db_block]
  set master [$inst getMaster]
  set transform [$inst getTransform]
  set edges {}
  set pitch 0

  # Signal pins on horizontal layers, and the tracks of the layer above
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if { $layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL" } {
          continue
        }
        set cut [$layer getUpperLayer]
        if { $cut eq "NULL" } {
          continue
        }
        set above [$cut getUpperLayer]
        if { $above eq "NULL" || [$above getDirection] ne "VERTICAL" } {
          continue
        }
        set grid [$block findTrackGrid $above]
        if { $grid eq "NULL" || [$grid getNumGridPatternsX] == 0 } {
          continue
        }
        lassign [$grid getGridPatternX 0] origin count step
        set rect [odb::Rect]
        $rect init [$box xMin] [$box yMin] [$box xMax] [$box yMax]
        $transform apply $rect
        lappend edges [list [$rect xMin] [$rect xMax] $origin $step]
        set pitch [expr { max($pitch, $step) }]
      }
    }
  }
  if { $edges eq {} } {
    return 0
  }

  # Shift that leaves the widest clearance between pins and tracks
  set best_shift 0
  set best_clearance ""
  for { set shift [expr { -$pitch / 2 }] } { $shift < $pitch / 2 } { incr shift } {
    set clearance ""
    foreach edge $edges {
      lassign $edge low high origin step
      set offset [expr { ($low + $shift - $origin) % $step }]
      set room [expr { min($offset, $step - $offset - ($high - $low)) }]
      if { $clearance eq "" || $room < $clearance } {
        set clearance $room
      }
    }
    if { $best_clearance eq "" || $clearance > $best_clearance
         || ($clearance == $best_clearance && abs($shift) < abs($best_shift)) } {
      set best_clearance $clearance
      set best_shift $shift
    }
  }
  return $best_shift
}

# -----------------------------------------------------------------------------
# Every placed macro moved by its shift
# -----------------------------------------------------------------------------
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set shift [macro_pin_shift $inst]
  if { $shift == 0 } {
    continue
  }
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr { $x + $shift }] $y
  $inst setPlacementStatus $status
  puts "macro_pin_tracks: [$inst getName] moved by [ord::dbu_to_microns $shift] um"
}
