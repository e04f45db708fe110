# Corner slack of the routed layout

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
