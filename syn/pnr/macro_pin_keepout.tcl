# A via from a macro pin on PIN_LAYER must not stand inside the macro's edge,
# where its landing reaches the macro's own supply straps. ACCESS_LAYER is
# blocked over the gap between the pins and the macro's obstruction on
# PIN_LAYER, up to the first supply stripe there, so every via to a pin stands
# outside the macro. The flow removes routing obstructions before its final
# report.

set pin_layer M4
set access_layer M5

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set access [$tech findLayer $access_layer]

# supply shapes on the access layer, which the blockage must leave clear
set supply_boxes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia] || [[$box getTechLayer] getName] eq $access_layer} {
        lappend supply_boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
}

foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set master [$inst getMaster]

  # the pin column and the obstruction behind it, in the master's coordinates
  set pin_min ""
  set pin_max ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        if {[[$shape getTechLayer] getName] ne $pin_layer} {
          continue
        }
        if {$pin_min eq "" || [$shape xMin] < $pin_min} {
          set pin_min [$shape xMin]
        }
        if {$pin_max eq "" || [$shape xMax] > $pin_max} {
          set pin_max [$shape xMax]
        }
      }
    }
  }
  set obstruction_min ""
  set obstruction_max ""
  foreach shape [$master getObstructions] {
    if {[$shape getTechLayer] ne "NULL" && [[$shape getTechLayer] getName] eq $pin_layer} {
      set obstruction_min [$shape xMin]
      set obstruction_max [$shape xMax]
    }
  }
  if {$pin_min eq "" || $obstruction_min eq ""} {
    continue
  }
  if {$pin_max <= $obstruction_min} {
    set gap [expr {$obstruction_min - $pin_max}]
  } elseif {$pin_min >= $obstruction_max} {
    set gap [expr {$pin_min - $obstruction_max}]
  } else {
    puts "macro pin keepout: [$inst getName] has pins on both sides of its obstruction, left open"
    continue
  }

  # the same gap beside the placed pins, on the side away from the edge
  set outline [$inst getBBox]
  set pin_edges {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      lappend pin_edges [$pin xMin] [$pin xMax]
    }
  }
  set pin_edges [lsort -integer $pin_edges]
  set pins_left [expr {[lindex $pin_edges 0] == [$outline xMin]}]
  if {$pins_left} {
    set x_low [lindex $pin_edges end]
    set x_high [expr {$x_low + $gap}]
  } else {
    set x_high [lindex $pin_edges 0]
    set x_low [expr {$x_high - $gap}]
  }
  set y_low [$outline yMin]
  set y_high [$outline yMax]

  # stop short of supply stripes that cross the gap
  foreach box $supply_boxes {
    lassign $box left bottom right top
    if {$left < $x_high && $right > $x_low && $bottom < $y_high && $top > $y_low} {
      if {$pins_left} {
        set x_high [expr {min($x_high, $left)}]
      } else {
        set x_low [expr {max($x_low, $right)}]
      }
    }
  }
  if {$x_high - $x_low < [$access getWidth]} {
    puts "macro pin keepout: [$inst getName] has supply metal right behind its pins, left open"
    continue
  }
  odb::dbObstruction_create $block $access $x_low $y_low $x_high $y_high
  puts "macro pin keepout: $access_layer blocked from $x_low to $x_high beside [$inst getName]"
}
