# Each placed macro is moved sideways by less than half a track so that its
# pins on PIN_LAYER lie halfway between two tracks of ACCESS_LAYER. A track over
# the middle of a pin lets the router drop a via into the pin, and the via's
# landing on PIN_LAYER then reaches past the pin to within the end-of-line
# spacing of the macro's own supply straps, which start one spacing behind the
# pins. Between tracks the pin is reached by a plain wire on its own layer.

set pin_layer M4
set access_layer M5

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set grid [$block findTrackGrid [$tech findLayer $access_layer]]
set track_x [$grid getGridX]
set origin [lindex $track_x 0]
set pitch [expr {[lindex $track_x 1] - $origin}]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }

  # pin centres relative to the tracks
  set offsets {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set layers {}
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        lappend layers [[$shape getTechLayer] getName]
      }
    }
    if {$pin_layer ni $layers} {
      continue
    }
    set pin [$iterm getBBox]
    set center [expr {([$pin xMin] + [$pin xMax]) / 2}]
    lappend offsets [expr {($center - $origin) % $pitch}]
  }
  set offsets [lsort -unique -integer $offsets]
  if {[llength $offsets] == 0} {
    continue
  }
  if {[llength $offsets] > 1} {
    puts "macro pin tracks: [$inst getName] has pins at [llength $offsets] offsets from the $access_layer tracks, left in place"
    continue
  }

  # move by the shorter way to the half pitch
  set shift [expr {$pitch / 2 - [lindex $offsets 0]}]
  set box [$inst getBBox]
  if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift > 0 ? $shift - $pitch : $shift + $pitch}]
  }
  if {$shift == 0} {
    continue
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro pin tracks: [$inst getName] moved by $shift database units"
}
