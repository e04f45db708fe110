# Supply grid of the partitioned layout

# The blocks and the top share the rails and the straps on M5 and M6, and a
# block that routes on M7 has straps there too. The top adds straps on M7 and
# M8, which take the supply pins of each block on the layer above its own top
# layer.
source [file join [file dirname [info script]] layout_partition.tcl]

# Connect the supply pins
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

set design $::env(DESIGN_NAME)
set is_top [expr {$design eq "vol_trellis"}]
if {$is_top} {
  set pin_layer M8
} else {
  set pin_layer [dict get $block_pin_layers $design]
}

# Rails and straps
define_pdn_grid -name {core} -voltage_domains {CORE} -pins $pin_layer
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
foreach {layer strap} $strap_layers {
  lassign $strap offset width spacing
  add_pdn_stripe -grid {core} -layer $layer -width $width -spacing $spacing -pitch $strap_pitch \
    -offset $offset
}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}

# Upper straps
if {$is_top || $pin_layer eq "M7"} {
  add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {11.52} -offset {1.0}
  add_pdn_connect -grid {core} -layers {M6 M7}
}
if {$is_top} {
  add_pdn_stripe -grid {core} -layer {M8} -width {0.288} -spacing {0.096} -pitch {11.52} -offset {1.0}
  add_pdn_connect -grid {core} -layers {M7 M8}
}

if {$is_top} {
  # Join the supply pins of each block to the straps above them
  foreach {master name} $partition_blocks {
    set layer [dict get $block_pin_layers $master]
    set above [expr {$layer eq "M6" ? "M7" : "M8"}]
    define_pdn_grid -name "block_$name" -voltage_domains {CORE} -macro -cells $master -halo {0 0 0 0}
    add_pdn_connect -grid "block_$name" -layers [list $layer $above]
  }
} else {
  # RAM macros, whose supply pins lie on M4
  define_pdn_grid -name {macros} -voltage_domains {CORE} -macro -orient {R0 R180 MX MY} \
    -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid {macros} -layers {M4 M5}
}
