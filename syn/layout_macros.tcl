# Macro columns

# The RAM macros of the platform have every signal pin on their left edge.
# Side by side, a macro's pin edge can face the back of its neighbour a few um
# away, and the router then leaves violations along that edge. The macros of
# the units below therefore stand in columns whose pin edges all face cells:
# the first column at the left edge of the core (mirrored), the last at the
# right edge, and the others back to back in pairs between them. Macros that
# no column takes are left to the macro placer.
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

# Place the columns at the edges and in pairs between them
proc place_columns {patterns} {
  global halo core_left core_right
  set columns [split_columns $patterns]
  set width [ord::dbu_to_microns [[[lindex $columns 0 0] getMaster] getWidth]]
  place_column [lindex $columns 0] [expr {$core_left + $halo}] MY
  if {[llength $columns] > 1} {
    set width [ord::dbu_to_microns [[[lindex $columns end 0] getMaster] getWidth]]
    place_column [lindex $columns end] [expr {$core_right - $width - $halo}] R0
  }
  set inner [lrange $columns 1 end-1]
  set slots [expr {([llength $inner] + 1) / 2}]
  for {set slot 0} {$slot < $slots} {incr slot} {
    set center [expr {$core_left + ($slot + 1) * ($core_right - $core_left) / ($slots + 1)}]
    set left [lindex $inner [expr {2 * $slot}]]
    set width [ord::dbu_to_microns [[[lindex $left 0] getMaster] getWidth]]
    place_column $left [expr {$center - $halo - $width}] R0
    if {2 * $slot + 1 < [llength $inner]} {
      place_column [lindex $inner [expr {2 * $slot + 1}]] [expr {$center + $halo}] MY
    }
  }
  puts "layout: [llength $columns] macro columns"
}

# Place the columns of a stretch of the core in pairs, back to back, with the
# spare width shared equally between the channels that the pin edges face. The
# macros of each column stand in two stacks, one from the bottom and one from
# the top of the core, so that a band across the middle of the stretch stays
# free of macros for the horizontal wires.
proc place_stacked_columns {patterns left right} {
  global halo core_left core_bottom core_height strap_layers strap_pitch
  set halo_y [lindex $::env(MACRO_PLACE_HALO) end]
  lassign [dict get $strap_layers M5] strap_offset strap_width strap_spacing
  set strap_gap [expr {($strap_offset + 1.5 * $strap_width + $strap_spacing + $strap_offset - $strap_width / 2 + $strap_pitch) / 2}]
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

    # Move the pin edge to the middle between two supply straps on M5, the
    # layer that the pins escape to
    set pin_x [expr {$orientation eq "MY" ? $x + $halo + $width : $x + $halo}]
    set shift [expr {fmod($strap_gap - fmod($pin_x - $core_left, $strap_pitch) + 2.5 * $strap_pitch, $strap_pitch) - $strap_pitch / 2}]
    set x [expr {$x + $shift}]
    set lower [expr {([llength $macros] + 1) / 2}]
    for {set slot 0} {$slot < [llength $macros]} {incr slot} {
      if {$slot < $lower} {
        set y [expr {$core_bottom + $halo_y + $slot * ($height + 2 * $halo_y)}]
      } else {
        set y [expr {$core_top - $halo_y - $height - ($slot - $lower) * ($height + 2 * $halo_y)}]
      }
      set inst [lindex $macros $slot]
      place_macro -macro_name [$inst getName] -location [list [expr {$x + $halo}] $y] -orientation $orientation
      $inst setPlacementStatus LOCKED
    }
    set x [expr {$x + $width + 2 * $halo}]
    if {$index % 2 == 0 && $index + 1 < $count} {
      set x [expr {$x + $channel}]
    }
  }
  puts "layout: $count macro columns in stacks, channels of [format %.1f $channel] um"
}

# Columns of each unit, left to right
switch -- $::env(DESIGN_NAME) {
  vol_dma {
    place_columns {u_wr.u_beat_ram.* u_rd.u_buffer.*}
  }
  vol_chol {
    place_columns {u_hs_ram.* u_ring.u_work_ram.* g_row*}
  }
  vol_trellis_search {
    source [file join [file dirname [info script]] layout_partition.tcl]
    # Keep the macros in the left part, so that the vertical tracks over the
    # right part stay free for the lane outputs along the right edge
    place_stacked_columns {u_drive.u_part2_ram.* u_drive.u_set_ram.* u_drive.u_[ht]* u_drive.u_cost_ram.* u_mac.*} \
      $core_left [expr {$core_left + 190}]
  }
}
