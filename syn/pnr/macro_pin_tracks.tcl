# =============================================================================
# macro_pin_tracks.tcl : keep vertical tracks off macro pin edges
# =============================================================================

# The RAM macros have their signal pins on M4 at one side edge, 24 nm from the
# ends of their own M4 supply straps. A via dropped from M5 into such a pin,
# or just behind it, brings its M4 enclosure within the spacing, end-of-line
# and corner rules of those straps. Each macro is therefore moved sideways by
# at most half an M5 pitch, so that its edge pins lie midway between two M5
# tracks, and the M5 track just behind the pins is blocked over the macro.
# The pins are then reached by M4 wire, or by a via outside the macro.

# -----------------------------------------------------------------------------
# Edge pins of one macro
# -----------------------------------------------------------------------------
# One entry for each signal pin on a horizontal layer: the pin's left and
# right x, its side (left, right or inner), the vertical layer above it and
# that layer's track origin and pitch.
proc macro_edge_pins { inst } {
  set block [ord::get_db_block]
  set transform [$inst getTransform]
  set outline [$inst getBBox]
  set pins {}

  foreach mterm [[$inst getMaster] getMTerms] {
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
        set side inner
        if { [$rect xMin] == [$outline xMin] } {
          set side left
        } elseif { [$rect xMax] == [$outline xMax] } {
          set side right
        }
        lappend pins [list [$rect xMin] [$rect xMax] $side $above $origin $step]
      }
    }
  }
  return $pins
}

# -----------------------------------------------------------------------------
# Sideways shift of one macro, in database units
# -----------------------------------------------------------------------------
# The shift that leaves the widest clearance between pins and tracks, and of
# those the smallest.
proc macro_pin_shift { pins } {
  set pitch 0
  foreach pin $pins {
    set pitch [expr { max($pitch, [lindex $pin 5]) }]
  }

  set best_shift 0
  set best_clearance ""
  for { set shift [expr { -$pitch / 2 }] } { $shift < $pitch / 2 } { incr shift } {
    set clearance ""
    foreach pin $pins {
      lassign $pin low high side layer origin step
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
# Every placed macro moved, and the track behind its edge pins blocked
# -----------------------------------------------------------------------------
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set pins [macro_edge_pins $inst]
  if { $pins eq {} } {
    continue
  }

  set shift [macro_pin_shift $pins]
  if { $shift != 0 } {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { $x + $shift }] $y
    $inst setPlacementStatus $status
    set pins [macro_edge_pins $inst]
  }

  # Half a pitch behind the pins, over the macro's height
  set blocks {}
  foreach pin $pins {
    lassign $pin low high side layer origin step
    if { $side eq "left" } {
      dict set blocks "$side [$layer getName]" [list $high [expr { $high + $step / 2 }] $layer]
    } elseif { $side eq "right" } {
      dict set blocks "$side [$layer getName]" [list [expr { $low - $step / 2 }] $low $layer]
    }
  }
  set outline [$inst getBBox]
  dict for {key block} $blocks {
    lassign $block left right layer
    odb::dbObstruction_create [ord::get_db_block] $layer \
      $left [$outline yMin] $right [$outline yMax]
  }
  puts "macro_pin_tracks: [$inst getName] moved by [ord::dbu_to_microns $shift] um,\
    [dict size $blocks] track(s) blocked"
}
