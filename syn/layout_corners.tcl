# Corner slack and unrouted nets of the routed layout

# Write the worst setup paths at the slow corner and hold paths at the fast one
set corner_report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set handle [open $corner_report w]
puts $handle "setup WC"
close $handle
report_checks -corner WC -path_delay max -group_path_count 3 -format full_clock_expanded >> $corner_report
set handle [open $corner_report a]
puts $handle "hold BC"
close $handle
report_checks -corner BC -path_delay min -group_path_count 3 -format full_clock_expanded >> $corner_report
puts "layout: corner slack in $corner_report"

# Count the signal nets with two or more pins and no wire, which the router
# leaves without a violation of its own
set unrouted 0
set checked 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr checked
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set route_report [file join $::env(REPORTS_DIR) 6_unrouted.rpt]
set handle [open $route_report w]
puts $handle "unrouted nets $unrouted of $checked"
close $handle
puts "layout: $unrouted of $checked nets unrouted, in $route_report"
