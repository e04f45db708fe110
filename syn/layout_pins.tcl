# Pins of the partitioned layout

# Every pin stands on a slot of its edge: every second track of the edge's
# layers, clear of the supply straps. The blocks and the top build the same
# slots from the same rows, so that a pin of one block meets the pin that it
# connects to at the same place across a channel of the top, and the top's
# ports meet the pins of the block beside them. A row names the bit of each
# side, or - where that side leaves the slot empty.

# The flow sources this file inside a procedure, and the procedures below read
# their settings as globals, so the whole file runs at the global level.
uplevel #0 {
  source [file join [file dirname [info script]] layout_partition.tcl]

  set db [ord::get_db]
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set design $::env(DESIGN_NAME)
  set die [$block getDieArea]
  set die_width [ord::dbu_to_microns [$die dx]]
  set die_height [ord::dbu_to_microns [$die dy]]
  set core [$block getCoreArea]
  set core_x [ord::dbu_to_microns [$core xMin]]
  set core_y [ord::dbu_to_microns [$core yMin]]
  set pin_count 0

  # Test whether a coordinate across a strap layer lies on one of its straps
  proc on_strap {layer position origin} {
    global strap_layers strap_pitch strap_clearance
    if {![dict exists $strap_layers $layer]} {
      return 0
    }
    lassign [dict get $strap_layers $layer] offset width spacing
    set phase [expr {fmod($position - $origin, $strap_pitch)}]
    if {$phase < 0} {
      set phase [expr {$phase + $strap_pitch}]
    }
    set low [expr {$offset - $width / 2 - $strap_clearance}]
    set high [expr {$offset + 1.5 * $width + $spacing + $strap_clearance}]
    return [expr {$phase >= $low && $phase <= $high}]
  }

  # List the slots of an edge between two coordinates along it, in order
  proc edge_slots {edge low high} {
    global block tech pin_layers pin_track_step core_x core_y
    set slots {}
    foreach name [dict get $pin_layers $edge] {
      set layer [$tech findLayer $name]
      set grid [$block findTrackGrid $layer]
      if {$edge eq "left" || $edge eq "right"} {
        set tracks [$grid getGridY]
        set origin $core_y
      } else {
        set tracks [$grid getGridX]
        set origin $core_x
      }
      set first [lindex $tracks 0]
      set pitch [expr {[lindex $tracks 1] - $first}]
      foreach track $tracks {
        if {(($track - $first) / $pitch) % $pin_track_step != 0} {
          continue
        }
        set position [ord::dbu_to_microns $track]
        if {$position < $low || $position > $high || [on_strap $name $position $origin]} {
          continue
        }
        lappend slots [list $position $name]
      }
    }
    return [lsort -real -index 0 $slots]
  }

  # Place one bit on a slot
  proc place_bit {edge bit slot} {
    global die_width die_height pin_count
    lassign $slot position layer
    switch -- $edge {
      left {set location [list 0 $position]}
      right {set location [list $die_width $position]}
      bottom {set location [list $position 0]}
      top {set location [list $position $die_height]}
    }
    place_pin -pin_name $bit -layer $layer -location $location -force_to_die_boundary
    incr pin_count
  }

  # Place the bits of one side of a list of rows on consecutive slots from a
  # coordinate, and return the coordinate after the last slot taken
  proc place_rows {edge low high rows side} {
    set slots [edge_slots $edge $low $high]
    if {[llength $rows] > [llength $slots]} {
      error "layout: [llength $rows] pins do not fit the [llength $slots] slots of the $edge edge from $low to $high um"
    }
    set index 0
    foreach row $rows {
      set bit [lindex $row $side]
      if {$bit ne "-"} {
        place_bit $edge $bit [lindex $slots $index]
      }
      incr index
    }
    if {$index == 0} {
      return $low
    }
    return [expr {[lindex $slots [expr {$index - 1}] 0] + 0.001}]
  }

  # Share a stretch of an edge equally between groups of rows
  proc spread_groups {edge low high groups side} {
    set share [expr {($high - $low) / [llength $groups]}]
    set start $low
    foreach rows $groups {
      place_rows $edge $start [expr {$start + $share}] $rows $side
      set start [expr {$start + $share}]
    }
  }

  # Rows that join the bits of two buses, from a first bit
  proc bus_rows {first_name second_name width {first_low 0} {second_low 0}} {
    set rows {}
    for {set bit 0} {$bit < $width} {incr bit} {
      set first [expr {$first_name eq "-" ? "-" : "$first_name\[[expr {$first_low + $bit}]\]"}]
      set second [expr {$second_name eq "-" ? "-" : "$second_name\[[expr {$second_low + $bit}]\]"}]
      lappend rows [list $first $second]
    }
    return $rows
  }

  # Rows that take one side's bits alone, the other side's slots left empty
  proc lone_rows {names side} {
    set rows {}
    foreach name $names {
      lappend rows [expr {$side == 0 ? [list $name -] : [list - $name]}]
    }
    return $rows
  }

  # Bits of the lanes, one group per lane, each a list of bus, first bus,
  # bits per lane
  proc lane_groups {lanes buses} {
    set groups {}
    for {set lane 0} {$lane < $lanes} {incr lane} {
      set rows {}
      foreach bus $buses {
        lassign $bus first second width
        lappend rows {*}[bus_rows $first $second $width [expr {$lane * $width}] [expr {$lane * $width}]]
      }
      lappend groups $rows
    }
    return $groups
  }

  # ---------------------------------------------------------------------------
  # Rows of the edges
  # ---------------------------------------------------------------------------

  set lanes 64
  set edge_low 3.0
  set edge_high [expr {$::env(PARTITION_BLOCK_HEIGHT) - 3.0}]

  # Search to array, search first. The glue drives the first three.
  set search_array_head [concat \
    [lone_rows {mode_trellis_i owner_switch_i owner_trellis_i} 1] \
    [list {pass_valid_o drive_pass_valid_i} {last_depth_o drive_last_depth_i} \
      {release_i release_o} {select_valid_i select_valid_o}] \
    [bus_rows sel_head_o drive_sel_head_i 37] \
    [bus_rows last_head_o drive_last_head_i 30] \
    [bus_rows meta_o drive_meta_i 16] \
    [bus_rows select_meta_i select_meta_o 16] \
    [bus_rows select_surv_i select_surv_o 608] \
    [bus_rows pass_o drive_pass_i 1177] \
    [bus_rows llr_ctx_o llr_ctx_i 1488]]
  set search_array_lanes [lane_groups $lanes {{lane_o drive_lane_i 89} {absent_o drive_absent_i 1}}]

  # Top to search, top first. Each input that the top also passes on to the
  # sweep has the output beside it, so that the two pins meet at the edge.
  set feed_rows {}
  foreach {input output width to_search} {re_i sweep_re_o 1177 1 tab_i sweep_tab_o 1318 1 slc_i sweep_slc_o 785 0} {
    for {set bit 0} {$bit < $width} {incr bit} {
      lappend feed_rows [list "$input\[$bit\]" [expr {$to_search ? "$input\[$bit\]" : "-"}]]
      lappend feed_rows [list "$output\[$bit\]" -]
    }
  }
  set top_search_rows [concat \
    [lone_rows {re_valid_i re_ready_o tab_valid_i idle_o} 1] \
    [lone_rows {re_valid_i re_ready_o sweep_re_valid_o sweep_re_ready_i tab_valid_i sweep_tab_valid_o \
      slc_valid_i sweep_slc_valid_o ctx_free_o res_valid_o sweep_ctx_valid_i} 0] \
    [list {llr_credit_i llr_credit_i}] \
    $feed_rows]

  # Top to array, top first
  set top_array_head [concat \
    [list {sweep_pass_valid_i sweep_pass_valid_i}] \
    [bus_rows sweep_pass_i sweep_pass_i 1177] \
    [bus_rows sweep_ctx_i sweep_ctx_i 93]]
  set top_array_lanes [lane_groups $lanes {{sweep_lane_i sweep_lane_i 89} {res_metric_o res_metric_o 22}
    {final_metric_o final_metric_o 22}}]
  set top_array_above [concat [lone_rows res_valid_o 1] [bus_rows res_pass_o res_pass_o 1177]]
  set top_array_below [concat \
    [list {final_valid_o final_valid_o} {recover_valid_o recover_valid_o}] \
    [bus_rows final_pass_o final_pass_o 1177] \
    [bus_rows final_ctx_o final_ctx_o 93] \
    [bus_rows recover_jseq_o recover_jseq_o 4] \
    [bus_rows recover_count_o recover_count_o 10]]

  # Clock and reset on the lower edge of each block
  set clock_rows {{clk_i clk_i} {rst_ni rst_ni}}

  # ---------------------------------------------------------------------------
  # Placement
  # ---------------------------------------------------------------------------

  # Place a block's side of a vertical edge: the head from the bottom, then the lanes
  proc place_block_edge {edge head lanes side offset} {
    global edge_low edge_high
    set next [place_rows $edge [expr {$edge_low + $offset}] [expr {$edge_high + $offset}] $head $side]
    if {[llength $lanes] > 0} {
      spread_groups $edge $next [expr {$edge_high + $offset}] $lanes $side
    }
  }

  switch -- $design {
    vol_trellis_search {
      place_block_edge right $search_array_head $search_array_lanes 0 0
      place_block_edge left $top_search_rows {} 1 0
      place_rows bottom [expr {$die_width / 2}] [expr {$die_width - $edge_low}] $clock_rows 1
    }
    vol_trellis_array {
      place_block_edge left $search_array_head $search_array_lanes 1 0
      place_block_edge right $top_array_head $top_array_lanes 1 0
      place_rows top $edge_low [expr {$die_width - $edge_low}] $top_array_above 1
      set next [place_rows bottom $edge_low [expr {$die_width - $edge_low}] $top_array_below 1]
      place_rows bottom $next [expr {$die_width - $edge_low}] $clock_rows 1
    }
    vol_trellis {
      set search_width [ord::dbu_to_microns [[$db findMaster vol_trellis_search] getWidth]]
      set array_width [ord::dbu_to_microns [[$db findMaster vol_trellis_array] getWidth]]
      set array_x [expr {$partition_margin + $search_width + $partition_gap}]
      place_block_edge left $top_search_rows {} 0 $partition_margin
      place_block_edge right $top_array_head $top_array_lanes 0 $partition_margin
      place_rows top [expr {$array_x + $edge_low}] [expr {$array_x + $array_width - $edge_low}] \
        $top_array_above 0
      place_rows bottom [expr {$array_x + $edge_low}] [expr {$array_x + $array_width - $edge_low}] \
        $top_array_below 0
      place_rows bottom [expr {$partition_margin + $search_width / 2}] [expr {$array_x - $edge_low}] \
        $clock_rows 0
    }
    default {
      error "layout: no pin rows for $design"
    }
  }

  # Every signal port must have a place
  set missing {}
  foreach bterm [$block getBTerms] {
    if {[[$bterm getNet] getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$bterm getBPins]] == 0} {
      lappend missing [$bterm getName]
    }
  }
  if {[llength $missing] > 0} {
    error "layout: [llength $missing] ports have no pin row, such as [lrange $missing 0 5]"
  }
  puts "layout: $pin_count pins placed on the rows of $design"
}
