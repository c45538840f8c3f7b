# ============================================================================
# layout_macro_snap.tcl
# Keep via tracks out of the macros' edge pins
# ============================================================================

# The RAM macros have their signal pins 24 nm deep at one edge, with supply
# straps 24 nm further in. A via landed on a track that crosses a pin ends its
# wire too close to the straps, which the router cannot repair. Each macro is
# moved along the edge normal by the least amount that keeps the tracks of the
# layers below and above the pins out of them, so that vias land on the outer
# edge or outside.

set block [ord::get_db_block]

# Origin and pitch of a layer's tracks that cross pins on a horizontal or a
# vertical layer, in DBU
proc cross_tracks {block layer horizontal} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL" || $grid eq ""} {
    return {}
  }
  if {$horizontal} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

# Whether a track of the grid lies strictly between low and high
proc track_between {grid low high} {
  lassign $grid origin pitch
  set track [expr {$origin + int(floor(double($low - $origin) / $pitch) + 1) * $pitch}]
  return [expr {$track < $high}]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # First signal pin, its layer and the macro edge that it sits on
  set pin_box ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[lsearch -exact {POWER GROUND} [$mterm getSigType]] >= 0} {
      continue
    }
    set mpin [lindex [$mterm getMPins] 0]
    set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
    set pin_box [$iterm getBBox]
    break
  }
  if {$pin_box eq ""} {
    continue
  }
  set inst_box [$inst getBBox]
  set horizontal [expr {[$pin_layer getDirection] eq "HORIZONTAL"}]
  if {$horizontal} {
    set low [$pin_box xMin]
    set high [$pin_box xMax]
    set outer_low [expr {$low == [$inst_box xMin]}]
    set outer_high [expr {$high == [$inst_box xMax]}]
  } else {
    set low [$pin_box yMin]
    set high [$pin_box yMax]
    set outer_low [expr {$low == [$inst_box yMin]}]
    set outer_high [expr {$high == [$inst_box yMax]}]
  }
  if {!$outer_low && !$outer_high} {
    continue
  }

  # A track may run on the outer edge of the pins. Inside them, and half their
  # depth beyond, a via would reach the straps.
  set guard [expr {($high - $low) / 2}]
  if {$outer_low} {
    set forbidden_low $low
    set forbidden_high [expr {$high + $guard}]
  } else {
    set forbidden_low [expr {$low - $guard}]
    set forbidden_high $high
  }

  # Cross tracks of the routing layers next to the pin layer
  set grids {}
  foreach cut [list [$pin_layer getLowerLayer] [$pin_layer getUpperLayer]] {
    if {$cut eq "NULL" || $cut eq ""} {
      continue
    }
    if {[$cut getType] eq "CUT"} {
      set routing [expr {$cut eq [$pin_layer getLowerLayer] ? [$cut getLowerLayer] : [$cut getUpperLayer]}]
    } else {
      set routing $cut
    }
    if {$routing ne "NULL" && $routing ne ""} {
      set grid [cross_tracks $block $routing $horizontal]
      if {$grid ne ""} {
        lappend grids $grid
      }
    }
  }
  if {$grids eq ""} {
    continue
  }

  # Least move, tried outward from zero in manufacturing-grid steps
  set step [[ord::get_db_tech] getManufacturingGrid]
  if {$step <= 0} {
    set step 1
  }
  set limit 0
  foreach grid $grids {
    set limit [expr {max($limit, [lindex $grid 1])}]
  }
  set shift ""
  for {set distance 0} {$distance <= 2 * $limit && $shift eq ""} {incr distance $step} {
    foreach candidate [lsort -unique [list $distance [expr {-$distance}]]] {
      set clear 1
      foreach grid $grids {
        if {[track_between $grid [expr {$forbidden_low + $candidate}] [expr {$forbidden_high + $candidate}]]} {
          set clear 0
          break
        }
      }
      if {$clear} {
        set shift $candidate
        break
      }
    }
  }
  if {$shift eq ""} {
    puts "Macro [$inst getName] keeps its place: no clear position within [expr {2 * $limit}] DBU"
    continue
  }
  if {$shift == 0} {
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  if {$horizontal} {
    $inst setLocation [expr {$x + $shift}] $y
  } else {
    $inst setLocation $x [expr {$y + $shift}]
  }
  $inst setPlacementStatus $status
  puts "Macro [$inst getName] moved by [expr {double($shift) / [$block getDbUnitsPerMicron]}] um"
}
