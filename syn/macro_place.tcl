# Every tile has its signal pins on M4 along one long edge (the left one in R0), and its own M4
# power rails end 48 nm inside that edge. A via from a pin up to M5 brings M4 round it that comes
# within spacing of the rail ends, so a thin M5 obstruction over each pin edge keeps vias off the
# pins and the router leaves every pin on M4, into the channel in front of it.
#
# The tiles stand in columns with their pin edges facing a channel of cells and every pin centred
# on an M4 track. They are never turned by 90 degrees, which would put the pins across the tracks.
#
# Every pin is also centred on an M5 track. The column positions follow the die, and where an M5
# track fell 4 nm inside the pin edge the router put vias there through the obstruction, with M4
# patches reaching the rail ends (76 violations in the record emitter).

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc tile_um {value} {
  return [expr {round($value * $::dbu)}]
}

# SETTINGS
# Narrowest channel in front of a pair of columns, and least space between the tiles of a column,
# in microns.
set channel 8.0
set tile_gap 1.0
# Space behind the back of a column and above and below the tiles, for the wires of the ports.
set back_gap 2.0
set edge_gap 1.0

# TRACKS
set m4 [[ord::get_db_tech] findLayer M4]
lassign [[$block findTrackGrid $m4] getGridPatternY 0] m4_origin m4_count m4_pitch
set m5 [[ord::get_db_tech] findLayer M5]
lassign [[$block findTrackGrid $m5] getGridPatternX 0] m5_origin m5_count m5_pitch
set keep_out [tile_um 0.1]

# TILES
set tiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend tiles $inst
  }
}
set tiles [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $tiles]

# Farthest start of a signal pin from the left edge, the pin centre from that edge, and the lowest
# pin centre, in R0.
proc pin_frame {master} {
  set start_x 0
  set centre_x 0
  set low_y [$master getHeight]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} continue
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set start_x [expr {max($start_x, [$box xMin])}]
        set centre_x [expr {max($centre_x, ([$box xMin] + [$box xMax]) / 2)}]
        set low_y [expr {min($low_y, ([$box yMin] + [$box yMax]) / 2)}]
      }
    }
  }
  return [list $start_x $centre_x $low_y]
}

# COLUMNS
# Columns come in pairs that face each other across one channel of cells (mirrored, then in R0),
# and pairs stand back to back. The tiles of a column are spread evenly over the core's height
# and the pairs over its width, so every channel is as wide as the core allows.
set core [$block getCoreArea]
set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set margin_y [tile_um $edge_gap]
set width 0
set height 0
foreach inst $tiles {
  set width [expr {max($width, [[$inst getMaster] getWidth])}]
  set height [expr {max($height, [[$inst getMaster] getHeight])}]
}

set per_column [expr {($core_height - 2 * $margin_y + [tile_um $tile_gap]) / ($height + [tile_um $tile_gap])}]
if {$per_column < 1} {
  error "macro_place: tiles are taller than the core"
}
set columns [expr {([llength $tiles] + $per_column - 1) / $per_column}]
if {$columns > 1 && $columns % 2 == 1} {
  incr columns
}
set per_column [expr {([llength $tiles] + $columns - 1) / $columns}]
set pairs [expr {($columns + 1) / 2}]
set free [expr {$core_width - 2 * [tile_um $back_gap] - ($pairs - 1) * [tile_um $back_gap] * 2 - $columns * $width}]
set channel_width [expr {$free / $pairs}]
if {$channel_width < [tile_um $channel]} {
  error "macro_place: channels of [expr {double($channel_width) / $dbu}] um are below $channel um, lower the utilization"
}
set pitch_y [expr {($core_height - $per_column * $height) / ($per_column + 1)}]

set placed 0
set index 0
foreach inst $tiles {
  set master [$inst getMaster]
  lassign [pin_frame $master] pin_x pin_centre_x pin_y
  if {$pin_x != 0} {
    error "macro_place: [$master getName] has signal pins off its left edge"
  }
  set column [expr {$index / $per_column}]
  set row [expr {$index % $per_column}]
  set pair [expr {$column / 2}]
  set pair_x [expr {[$core xMin] + [tile_um $back_gap] + $pair * (2 * $width + $channel_width + 2 * [tile_um $back_gap])}]
  if {$column % 2 == 0} {
    set orient MY
    set x $pair_x
  } else {
    set orient R0
    set x [expr {$pair_x + $width + $channel_width}]
  }
  set y [expr {[$core yMin] + $pitch_y + $row * ($height + $pitch_y)}]
  incr index

  if {$orient == "MY"} {
    set pin_centre [expr {$x + [$master getWidth] - $pin_centre_x - $m5_origin}]
  } else {
    set pin_centre [expr {$x + $pin_centre_x - $m5_origin}]
  }
  set x [expr {$x + ($m5_pitch - $pin_centre % $m5_pitch) % $m5_pitch}]

  if {$orient == "MY"} {
    set pin_edge [expr {$x + [$master getWidth]}]
    set strip [list [expr {$pin_edge - $keep_out}] $pin_edge]
  } else {
    set pin_edge $x
    set strip [list $pin_edge [expr {$pin_edge + $keep_out}]]
  }
  set pin_centre [expr {$y + $pin_y - $m4_origin}]
  set y [expr {$y + ($m4_pitch - $pin_centre % $m4_pitch) % $m4_pitch}]

  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] \
    [expr {double($y) / $dbu}]] -orientation $orient -exact
  $inst setPlacementStatus FIRM

  # No via from M4 up to M5 may land on a pin.
  odb::dbObstruction_create $block $m5 [lindex $strip 0] $y [lindex $strip 1] [expr {$y + [$master getHeight]}]
  incr placed
}

puts "macro_place: $placed tiles in $columns columns of $per_column, channels of [expr {double($channel_width) / $dbu}] um"
