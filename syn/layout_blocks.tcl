# Blocks of the partitioned top

# Place the blocks side by side on the margin, at exactly the origins that
# layout_pins.tcl counts with
source [file join [file dirname [info script]] layout_partition.tcl]

set block [ord::get_db_block]
set x $partition_margin
foreach {master name} $partition_blocks {
  set inst [$block findInst $name]
  if {$inst eq "NULL" || [[$inst getMaster] getName] ne $master} {
    error "layout: no block $name of $master"
  }
  place_macro -macro_name $name -location [list $x $partition_margin] -orientation R0 -exact
  $inst setPlacementStatus LOCKED
  puts "layout: block $name at $x $partition_margin"
  set x [expr {$x + [ord::dbu_to_microns [[$inst getMaster] getWidth]] + $partition_gap}]
}
