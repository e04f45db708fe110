# Reset timing after placement

# Time the reset pins of the registers, now that the reset net is buffered
unset_path_exceptions -to [all_registers -async_pins]

# Time the reset port of a unit alone, whose reset comes synchronized
if {[llength [get_cells -quiet {u_rst_sync.*}]] == 0} {
  unset_path_exceptions -from [get_ports rst_ni]
  puts "layout: reset port and reset pins timed from here on"
} else {
  puts "layout: reset pins timed from here on, raw reset port left untimed"
}
