# Supply check of the partitioned top

# Check that the grid of the top reaches every block and cell. The verdict goes
# to the log, which the layout report reads.
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net -floorplanning} message]} {
    puts "layout: supply check of $net failed: $message"
  } else {
    puts "layout: supply check of $net passed"
  }
}
