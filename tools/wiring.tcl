# wiring faults of the final layout
set layout $::env(RESULTS_DIR)/6_final.odb
set report $::env(REPORTS_DIR)/6_wiring.rpt
file delete -force $report

read_db $layout
set faults [check_wiring -verbose]
if {![string is integer -strict $faults] || $faults < 0} {
  error "check_wiring returned '$faults'"
}

set channel [open $report w]
puts $channel "section wiring"
puts $channel "layout [file tail $layout]"
puts $channel "faults $faults"
puts $channel "section end"
close $channel
