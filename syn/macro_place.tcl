# RAM macros in columns across the core, each column with its pin edge facing a channel of
# standard cells to its left
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [$core xMin]
set core_ly [$core yMin]
set core_ux [$core xMax]
set core_uy [$core yMax]
set gap_y [expr {round(1.08 * $dbu)}]

# pin layer tracks
proc track_grid {block layer_name} {
  set layer [[[ord::get_db] getTech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  set tracks [$grid getGridY]
  return [list [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
}

# centre of the lowest signal pin above the macro's origin, and its layer
proc pin_offset {master} {
  set best {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set center [expr {([$box yMin] + [$box yMax]) / 2}]
        if {$best eq {} || $center < [lindex $best 0]} {
          set best [list $center [[$box getTechLayer] getName]]
        }
      }
    }
  }
  return $best
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# columns, filled bottom up in name order
set columns {}
set column {}
set height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set macro_height [$master getHeight]
  if {$column ne {} && $height + $macro_height + $gap_y > $core_uy - $core_ly} {
    lappend columns $column
    set column {}
    set height 0
  }
  lappend column [lindex $entry 1]
  incr height [expr {$macro_height + $gap_y}]
}
if {$column ne {}} {
  lappend columns $column
}

set total_width 0
set column_widths {}
foreach column $columns {
  set width 0
  foreach inst $column {
    set width [expr {max($width, [[$inst getMaster] getWidth])}]
  }
  lappend column_widths $width
  incr total_width $width
}
set channel [expr {($core_ux - $core_lx - $total_width) / ([llength $columns] + 1)}]
if {$channel < 10 * $dbu} {
  error "macro columns leave channels of [expr {double($channel) / $dbu}] um"
}
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

# Every macro keeps the orientation R0, because a mirror in y moves its pins half a track off the
# pin layer's grid. The origin is raised to the next track of the lowest pin.
# An M5 blockage over each pin edge keeps the router from dropping a via onto every pin along
# one M5 track, where the vias of neighbouring pins break cut spacing and end-of-line rules. The
# pins are then reached on M4 from the channel, where the vias can be staggered.
set m5 [$tech findLayer M5]
set pin_keepout_out [expr {round(0.6 * $dbu)}]
set pin_keepout_in [expr {round(0.1 * $dbu)}]

set x [expr {$core_lx + $channel}]
foreach column $columns width $column_widths {
  set x [expr {$core_lx + (($x - $core_lx) / $site_width) * $site_width}]
  set y $core_ly
  foreach inst $column {
    set master [$inst getMaster]
    lassign [pin_offset $master] pin_y pin_layer
    lassign [track_grid $block $pin_layer] track_origin track_step
    set track [expr {($y + $pin_y - $track_origin + $track_step - 1) / $track_step}]
    set y [expr {$track_origin + $track * $track_step - $pin_y}]
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    set y [expr {$y + [$master getHeight] + $gap_y}]
  }
  if {$y - $gap_y > $core_uy} {
    error "a macro column is taller than the core"
  }
  odb::dbObstruction_create $block $m5 [expr {$x - $pin_keepout_out}] $core_ly \
    [expr {$x + $pin_keepout_in}] [expr {$y - $gap_y}]
  set x [expr {$x + $width + $channel}]
}
puts "placed [llength $macros] macros in [llength $columns] columns, channels of\
  [format %.1f [expr {double($channel) / $dbu}]] um"
