# ============================================================================
# macro_snap.tcl : keep M5 tracks off the pins of placed macros
# ============================================================================
# The RAM macros have their signal pins on M4, three tracks apart along one
# edge. Where an M5 track crosses that column of pins, the router reaches
# each pin by a via from above, and vias at the pin pitch break spacing
# rules. Each macro is moved right by less than one M5 pitch, to the place
# where the M5 tracks pass farthest from its signal pins. The halo is far
# wider than the move, so no macro comes near another.

# Distance from the nearest M5 track to the span low..high, 0 if one crosses
proc m5_track_distance {low high origin step} {
  set below [expr {$origin + int(floor(double($low - $origin) / $step)) * $step}]
  set above [expr {$below + $step}]
  if {$above <= $high} {
    return 0
  }
  return [expr {min($low - $below, $above - $high)}]
}

set block [ord::get_db_block]
set m5_grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$m5_grid getGridPatternX 0] m5_origin m5_count m5_step

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set spans {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND}} {
      set box [$iterm getBBox]
      lappend spans [list [$box xMin] [$box xMax]]
    }
  }
  set spans [lsort -unique $spans]

  # Largest clearance over the moves of less than one pitch
  set best_shift 0
  set best_clearance -1
  for {set shift 0} {$shift < $m5_step} {incr shift} {
    set clearance $m5_step
    foreach span $spans {
      lassign $span low high
      set distance [m5_track_distance [expr {$low + $shift}] [expr {$high + $shift}] \
                      $m5_origin $m5_step]
      set clearance [expr {min($clearance, $distance)}]
    }
    if {$clearance > $best_clearance} {
      set best_clearance $clearance
      set best_shift $shift
    }
  }
  if {$best_clearance <= 0} {
    error "macro_snap: no place for [$inst getName] keeps the M5 tracks off its pins"
  }

  if {$best_shift > 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $best_shift}] $y
    $inst setPlacementStatus $status
  }
  puts "macro_snap: [$inst getName] moved by $best_shift, tracks $best_clearance off its pins"
}
