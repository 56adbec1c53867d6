set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set via_layer [$tech findLayer M5]
set pin_layer [$tech findLayer M4]
set outside [ord::microns_to_dbu 0.048]
set inside [ord::microns_to_dbu 0.100]
set clearance [ord::microns_to_dbu 0.024]
set narrowest [ord::microns_to_dbu 0.024]

# SUPPLY STRAPS ON M5
set straps {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia] || [$box getTechLayer] ne $via_layer} {
        continue
      }
      lappend straps [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }
}

# STRIPS ALONG THE PIN EDGES
# A strip runs from just outside the pin edge to the end of the pins, less the straps that cross it.
set strips 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set outline [$inst getBBox]
  set left 0
  set right 0
  set bottom ""
  set top ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$iterm getNet] eq "NULL" || [$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set on_layer 0
    foreach mpin [$mterm getMPins] {
      foreach pin_box [$mpin getGeometry] {
        if {[$pin_box getTechLayer] eq $pin_layer} {
          set on_layer 1
        }
      }
    }
    if {!$on_layer} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$outline xMin]} {
      incr left
    } elseif {[$pin xMax] == [$outline xMax]} {
      incr right
    } else {
      continue
    }
    if {$bottom eq "" || [$pin yMin] < $bottom} {
      set bottom [$pin yMin]
    }
    if {$top eq "" || [$pin yMax] > $top} {
      set top [$pin yMax]
    }
  }
  if {$left == 0 && $right == 0} {
    continue
  }
  if {$left >= $right} {
    set pieces [list [list [expr {[$outline xMin] - $outside}] [expr {[$outline xMin] + $inside}]]]
  } else {
    set pieces [list [list [expr {[$outline xMax] - $inside}] [expr {[$outline xMax] + $outside}]]]
  }

  foreach strap $straps {
    lassign $strap strap_left strap_bottom strap_right strap_top
    if {$strap_top < $bottom || $strap_bottom > $top} {
      continue
    }
    set clear_left [expr {$strap_left - $clearance}]
    set clear_right [expr {$strap_right + $clearance}]
    set kept {}
    foreach piece $pieces {
      lassign $piece piece_left piece_right
      if {$clear_right <= $piece_left || $clear_left >= $piece_right} {
        lappend kept $piece
        continue
      }
      if {$clear_left > $piece_left} {
        lappend kept [list $piece_left $clear_left]
      }
      if {$clear_right < $piece_right} {
        lappend kept [list $clear_right $piece_right]
      }
    }
    set pieces $kept
  }

  foreach piece $pieces {
    lassign $piece piece_left piece_right
    if {$piece_right - $piece_left < $narrowest} {
      continue
    }
    odb::dbObstruction_create $block $via_layer $piece_left $bottom $piece_right $top
    incr strips
  }
}
puts "Blocked M5 over the pin edges of macros in $strips strips"
