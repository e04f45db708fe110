# Fan-out trees of a netlist

# Find the pin that drives a net
proc net_driver {net} {
  set found {}
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[$pin is_driver]} {
      set found $pin
    }
  }
  $pins finish
  return $found
}

# Buffers and inverters only repeat a net
proc is_repeater {cell} {
  expr {[get_property $cell is_buffer] || [get_property $cell is_inverter]}
}

# Find the output net of a cell
proc cell_output {cell} {
  set found {}
  set pins [$cell pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[$pin is_driver] && [$pin net] ne ""} {
      set found [$pin net]
    }
  }
  $pins finish
  return $found
}

# List the input nets of a cell
proc cell_inputs {cell} {
  set inputs {}
  set pins [$cell pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[$pin is_load] && [$pin net] ne ""} {
      lappend inputs [$pin net]
    }
  }
  $pins finish
  return $inputs
}

# Walk back through buffers and inverters to the net that a register, gate or port sets
proc root_net {net} {
  set pin [net_driver $net]
  if {$pin eq "" || [$pin is_top_level_port]} {
    return $net
  }
  set cell [$pin instance]
  if {[is_repeater $cell]} {
    return [root_net [lindex [cell_inputs $cell] 0]]
  }
  return $net
}

# Count the pins behind a net, through buffers and inverters
proc tree_sinks {net} {
  set count 0
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {![$pin is_load] || [$pin is_top_level_port]} {
      continue
    }
    set cell [$pin instance]
    if {[is_repeater $cell]} {
      incr count [tree_sinks [cell_output $cell]]
    } else {
      incr count
    }
  }
  $pins finish
  return $count
}

# Describe what sets a root net: a port, a register, or a gate and its inputs
proc net_source {net depth} {
  set pin [net_driver $net]
  if {$pin eq ""} {
    return "undriven"
  }
  if {[$pin is_top_level_port]} {
    return "port [get_full_name $pin]"
  }
  set cell [$pin instance]
  set kind [get_property $cell ref_name]
  if {[is_repeater $cell]} {
    return [net_source [root_net $net] $depth]
  }
  set text "$kind [get_full_name $cell]"
  if {$depth > 0 && [llength [cell_inputs $cell]] > 0 && ![regexp {DFF|DLL|DHL|fakeram|fakeregfile} $kind]} {
    set sources {}
    foreach input [cell_inputs $cell] {
      lappend sources [net_source $input [expr {$depth - 1}]]
    }
    append text " from {[join $sources {, }]}"
  }
  return $text
}

# Name the registers, ports and macros in the input cone of a gate, folded to
# their variable with every index as [*]. The walk stops at a register and
# after eight gate levels.
proc cone_registers {net} {
  set seen [dict create]
  set names [dict create]
  set frontier [list [list $net 0]]
  while {[llength $frontier] > 0} {
    set frontier [lassign $frontier item]
    lassign $item current level
    set key [get_full_name $current]
    if {[dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    set pin [net_driver $current]
    if {$pin eq ""} {
      continue
    }
    if {[$pin is_top_level_port]} {
      dict set names "port [regsub -all {\[[0-9]+\]} [get_full_name $pin] {[*]}]" 1
      continue
    }
    set cell [$pin instance]
    if {[regexp {DFF|DLL|DHL|fakeram|fakeregfile} [get_property $cell ref_name]]} {
      set name [regsub {\$.*$} [string map {\\ {}} [get_full_name $cell]] {}]
      dict set names [regsub -all {\[[0-9]+\]} $name {[*]}] 1
      continue
    }
    if {$level >= 8} {
      continue
    }
    foreach input [cell_inputs $cell] {
      lappend frontier [list $input [expr {$level + 1}]]
    }
  }
  return [lsort [dict keys $names]]
}

# Print the widest trees, starting from the nets of a fan-out report. Tie cells are left out,
# because the router places one beside each group of loads.
proc report_wide_nets {report count} {
  set handle [open $report r]
  set text [read $handle]
  close $handle
  set roots [dict create]
  foreach line [split $text "\n"] {
    if {[regexp {^\s+(\S+): ([0-9.]+), limit} $line -> name fanout]} {
      set root [root_net [get_nets $name]]
      dict set roots [get_full_name $root] $root
    }
  }
  set rows {}
  dict for {name net} $roots {
    set driver [net_driver $net]
    if {$driver ne "" && ![$driver is_top_level_port] &&
        [regexp {^TIE} [get_property [$driver instance] ref_name]]} {
      continue
    }
    lappend rows [list [tree_sinks $net] $name $net]
  }
  set shown 0
  foreach row [lsort -integer -decreasing -index 0 $rows] {
    if {$shown >= $count} {
      break
    }
    lassign $row sinks name net
    set source [net_source $net 1]
    if {[regexp { from \{} $source]} {
      append source " registers {[join [cone_registers $net] {, }]}"
    }
    puts "synth: fanout $sinks net $name source $source"
    incr shown
  }
}
