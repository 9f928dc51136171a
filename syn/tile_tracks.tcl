# Tile pins off the vertical tracks
# A tile's signal pins sit in one column at its edge, a track's width from the ends of its own
# supply rails. Where a vertical track of the layer above crosses that column, the router reaches
# the pins by vias whose landing comes within spacing of the rail ends, and those violations never
# clear. Each tile is moved by under half a track pitch so that the column lies midway between
# two tracks, and the pins are then reached along their own layer.
set block [ord::get_db_block]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue

  # PIN COLUMN
  set left {}
  set right {}
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} continue
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
      }
    }
    set box [$iterm getBBox]
    lappend left [$box xMin]
    lappend right [$box xMax]
  }
  if {$pin_layer eq "" || [llength [lsort -unique $left]] != 1 || [llength [lsort -unique $right]] != 1} {
    puts "Tile [$inst getName] keeps its place: its pins are not in one column."
    continue
  }
  set center [expr {([lindex $left 0] + [lindex $right 0]) / 2}]

  # TRACKS OF THE LAYER ABOVE
  set track_layer [[$pin_layer getUpperLayer] getUpperLayer]
  set grid [$block findTrackGrid $track_layer]
  lassign [$grid getGridPatternX 0] origin count step

  # Nearest shift that puts the column midway between two tracks
  set shift [expr {($origin + $step / 2 - $center) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "Tile [$inst getName] moved by $shift database units, off the [$track_layer getName] tracks."
}
