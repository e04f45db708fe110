# Macro columns and diagonals

# The RAM macros of the platform have every signal pin on their left edge.
# Side by side, a macro's pin edge can face the back of its neighbour a few um
# away, and the router then leaves violations along that edge. The macros of
# the units below therefore stand in columns or on a diagonal, with every pin
# edge facing cells. Columns go at the core edges, mirrored at the left, with
# the others back to back in pairs between them. Macros that neither takes are
# left to the macro placer.
set block [ord::get_db_block]
set core [$block getCoreArea]
set halo [lindex $::env(MACRO_PLACE_HALO) 0]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_height [ord::dbu_to_microns [$core dy]]

# List the macros whose names match a pattern, in name order
proc find_macros {pattern} {
  global block
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock] && [string match $pattern [$inst getName]]} {
      lappend macros $inst
    }
  }
  if {[llength $macros] == 0} {
    error "layout: no macro matches $pattern"
  }
  return [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
}

# Split the macros of each pattern into columns that fit the core height
proc split_columns {patterns} {
  global halo core_height
  set columns {}
  foreach pattern $patterns {
    set macros [find_macros $pattern]
    set height [ord::dbu_to_microns [[[lindex $macros 0] getMaster] getHeight]]
    set capacity [expr {int($core_height / ($height + 2 * $halo))}]
    if {$capacity == 0} {
      error "layout: the core is too low for the macros $pattern"
    }
    set count [expr {([llength $macros] + $capacity - 1) / $capacity}]
    set per_column [expr {([llength $macros] + $count - 1) / $count}]
    for {set first 0} {$first < [llength $macros]} {incr first $per_column} {
      lappend columns [lrange $macros $first [expr {$first + $per_column - 1}]]
    }
  }
  return $columns
}

# Place one column with its spare height shared equally between the macros
proc place_column {macros x orientation} {
  global core_bottom core_height
  set height [ord::dbu_to_microns [[[lindex $macros 0] getMaster] getHeight]]
  set gap [expr {$core_height / [llength $macros] - $height}]
  set y [expr {$core_bottom + $gap / 2}]
  foreach inst $macros {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    $inst setPlacementStatus LOCKED
    set y [expr {$y + $height + $gap}]
  }
}

# Width of the signal pins of a macro, in database units
proc pin_width {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      set box [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getBox]
      return [expr {[$box xMax] - [$box xMin]}]
    }
  }
  error "layout: [$master getName] has no signal pin"
}

# Move a pin edge that faces left so that no M5 track crosses the pins. On a
# track the router drops its via onto the pin and pads the M4 end to minimum
# area to the right, into the power straps that start 24 nm behind them. Halfway
# between two tracks it comes in on M4 from the cells instead.
proc clear_pin_tracks {x master} {
  global block
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
  lassign [$grid getGridPatternX 0] origin count step
  set width [pin_width $master]
  set edge [ord::microns_to_dbu $x]
  set offset [expr {($edge - $origin) % $step}]
  if {$offset > 0 && $step - $offset > $width} {
    return $x
  }
  set shift [expr {($offset - ($step - $width) / 2) % $step}]
  return [ord::dbu_to_microns [expr {$edge - $shift}]]
}

# Place the columns at the edges and in pairs between them. The columns whose
# pins face left move left off the M5 tracks.
proc place_columns {patterns} {
  global halo core_left core_right
  set columns [split_columns $patterns]
  set width [ord::dbu_to_microns [[[lindex $columns 0 0] getMaster] getWidth]]
  place_column [lindex $columns 0] [expr {$core_left + $halo}] MY
  if {[llength $columns] > 1} {
    set master [[lindex $columns end 0] getMaster]
    set width [ord::dbu_to_microns [$master getWidth]]
    set x [clear_pin_tracks [expr {$core_right - $width - $halo}] $master]
    place_column [lindex $columns end] $x R0
  }
  set inner [lrange $columns 1 end-1]
  set slots [expr {([llength $inner] + 1) / 2}]
  for {set slot 0} {$slot < $slots} {incr slot} {
    set center [expr {$core_left + ($slot + 1) * ($core_right - $core_left) / ($slots + 1)}]
    set left [lindex $inner [expr {2 * $slot}]]
    set master [[lindex $left 0] getMaster]
    set width [ord::dbu_to_microns [$master getWidth]]
    place_column $left [clear_pin_tracks [expr {$center - $halo - $width}] $master] R0
    if {2 * $slot + 1 < [llength $inner]} {
      place_column [lindex $inner [expr {2 * $slot + 1}]] [expr {$center + $halo}] MY
    }
  }
  puts "layout: [llength $columns] macro columns"
}

# Read the pitch, the first centre and the width of the M5 stripe pairs of the
# power grid
proc stripe_pairs {} {
  set file [open $::env(PDN_TCL)]
  set script [regsub -all {\\\n} [read $file] " "]
  close $file
  foreach line [split $script "\n"] {
    if {[regexp {^\s*add_pdn_stripe\s.*-layer \{?M5\}?\s} $line] &&
        [regexp -- {-width \{?([0-9.]+)} $line -> width] &&
        [regexp -- {-spacing \{?([0-9.]+)} $line -> spacing] &&
        [regexp -- {-pitch \{?([0-9.]+)} $line -> pitch] &&
        [regexp -- {-offset \{?([0-9.]+)} $line -> offset]} {
      return [list $pitch [expr {$offset + ($width + $spacing) / 2}] [expr {2 * $width + $spacing}]]
    }
  }
  error "layout: no M5 stripes in $::env(PDN_TCL)"
}

# Move a pin edge so that the nearest M5 stripe pair runs inside the halo in
# front of it, at least half a micron from the pins and from the row ends. A
# stripe over the rows gets via stacks down to the M2 rails, which take M4
# tracks from the pins and leave them only a narrow strip of M5 for their
# jogs. Side is -1 where the halo lies left of the pins.
proc clear_pin_edge {pin_edge side} {
  global halo core_left
  lassign [stripe_pairs] pitch first pair_width
  set centre [expr {$pin_edge + $side * $halo / 2.0}]
  set phase [expr {fmod($centre - $core_left - $first, $pitch)}]
  if {$phase < 0} {
    set phase [expr {$phase + $pitch}]
  }
  if {$phase >= $pitch / 2} {
    set phase [expr {$phase - $pitch}]
  }
  set slack [expr {$halo / 2.0 - $pair_width / 2 - 0.5}]
  if {abs($phase) <= $slack} {
    return $pin_edge
  }
  return [expr {$pin_edge - $phase}]
}

# Place macros on a diagonal of the core between two x positions, left to
# right and bottom to top, each in the middle of an equal slot with its pins
# facing left. No band of the core then holds two of them, so a wire across
# the core passes over one at most.
proc place_diagonal {pattern left right} {
  global core_bottom core_height
  set macros [find_macros $pattern]
  set master [[lindex $macros 0] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set count [llength $macros]
  set slot [expr {($right - $left) / $count}]
  set x [expr {$left + ($slot - $width) / 2}]
  set y [expr {$core_bottom + ($core_height / $count - $height) / 2}]
  foreach inst $macros {
    place_macro -macro_name [$inst getName] -location [list [clear_pin_edge $x -1] $y] -orientation R0
    $inst setPlacementStatus LOCKED
    set x [expr {$x + $slot}]
    set y [expr {$y + $core_height / $count}]
  }
  puts "layout: diagonal of $count macros"
}

# Place the columns of a stretch of the core in pairs, back to back, with the
# spare width shared equally between the channels that the pin edges face. The
# macros of each column stand in two stacks, one from the bottom and one from
# the top of the core, so that a band across the middle of the stretch stays
# free of macros for the horizontal wires.
proc place_stacked_columns {patterns left right} {
  global halo core_bottom core_height
  set halo_y [lindex $::env(MACRO_PLACE_HALO) end]
  set columns [split_columns $patterns]
  set count [llength $columns]
  set used 0
  foreach column $columns {
    set used [expr {$used + [ord::dbu_to_microns [[[lindex $column 0] getMaster] getWidth]] + 2 * $halo}]
  }
  set channels [expr {$count / 2}]
  set channel [expr {($right - $left - $used) / max($channels, 1)}]
  if {$channel < 0} {
    error "layout: the macro columns need [format %.1f $used] um, more than the stretch of [expr {$right - $left}] um"
  }

  set x $left
  set core_top [expr {$core_bottom + $core_height}]
  for {set index 0} {$index < $count} {incr index} {
    set macros [lindex $columns $index]
    set master [[lindex $macros 0] getMaster]
    set width [ord::dbu_to_microns [$master getWidth]]
    set height [ord::dbu_to_microns [$master getHeight]]
    set orientation [expr {$index % 2 == 0 ? "MY" : "R0"}]
    set lower [expr {([llength $macros] + 1) / 2}]
    for {set slot 0} {$slot < [llength $macros]} {incr slot} {
      if {$slot < $lower} {
        set y [expr {$core_bottom + $halo_y + $slot * ($height + 2 * $halo_y)}]
      } else {
        set y [expr {$core_top - $halo_y - $height - ($slot - $lower) * ($height + 2 * $halo_y)}]
      }
      set inst [lindex $macros $slot]
      set macro_x [expr {$x + $halo}]
      if {$orientation eq "R0"} {
        set macro_x [clear_pin_tracks $macro_x $master]
      }
      place_macro -macro_name [$inst getName] -location [list $macro_x $y] -orientation $orientation
      $inst setPlacementStatus LOCKED
    }
    set x [expr {$x + $width + 2 * $halo}]
    if {$index % 2 == 0 && $index + 1 < $count} {
      set x [expr {$x + $channel}]
    }
  }
  puts "layout: $count macro columns in stacks, channels of [format %.1f $channel] um"
}

# Macros of each unit
switch -- $::env(DESIGN_NAME) {
  vol_dma {
    # Give each read buffer macro a stretch of cells of its own in front of
    # its pins. Stacked at the core edge, the four shared one strip with the
    # ports behind them, whose nets came down over the macros into it.
    set beat [find_macros u_wr.u_beat_ram.*]
    set width [ord::dbu_to_microns [[[lindex $beat 0] getMaster] getWidth]]
    set pin_edge [clear_pin_edge [expr {$core_left + $halo + $width}] 1]
    place_column $beat [expr {$pin_edge - $width}] MY
    place_diagonal u_rd.u_buffer.* [expr {$pin_edge + $halo}] $core_right
  }
  vol_chol {
    place_columns {u_hs_ram.* u_ring.u_work_ram.* g_row*}
  }
  vol_trellis_search {
    # Keep the macros in the left part, so that the vertical tracks over the
    # right part stay free for the lane outputs along the right edge
    place_stacked_columns {u_drive.u_store.u_part2_ram.* u_drive.u_store.u_set_ram.* u_drive.u_store.u_[ht]*
      u_drive.u_store.u_cost_ram.* u_mac.*} $core_left [expr {$core_left + 200}]
  }
}
