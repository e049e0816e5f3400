# Via keep-out at macro pin faces

# Keep vias off the strip of each macro face that holds signal pins, from the
# face to the ends of the macro's supply stripes. The 128x64 register file has
# its M4 supply stripes 24 nm behind its pins, and the enclosure of a via dropped
# into a pin reached them. Pins are then entered along M4 from outside the face.
set keepout_depth [ord::microns_to_dbu 0.048]
set tech [ord::get_db_tech]
set block [ord::get_db_block]
set cut_layers [list [$tech findLayer V3] [$tech findLayer V4]]
set strips 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]

  # Collect the span of the signal pins on the left and right faces
  array unset span
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == $left} {
      set face left
    } elseif {[$pin xMax] == $right} {
      set face right
    } else {
      continue
    }
    if {[info exists span($face)]} {
      lassign $span($face) low high
      set span($face) [list [expr {min($low, [$pin yMin])}] [expr {max($high, [$pin yMax])}]]
    } else {
      set span($face) [list [$pin yMin] [$pin yMax]]
    }
  }

  # Block both via layers that reach M4 over each strip
  foreach face [array names span] {
    lassign $span($face) low high
    if {$face eq "left"} {
      set x1 $left
      set x2 [expr {$left + $keepout_depth}]
    } else {
      set x1 [expr {$right - $keepout_depth}]
      set x2 $right
    }
    foreach layer $cut_layers {
      odb::dbObstruction_create $block $layer $x1 $low $x2 $high
    }
    incr strips
  }
}
puts "macro_pin_keepout: $strips pin faces kept free of vias"
