set figures $::env(REPORTS_DIR)/6_corner_figures.rpt
set channel [open $figures w]

proc section {channel title} {
  puts $channel "section $title"
  flush $channel
}

# worst endpoint per path group, then every failing endpoint
section $channel "setup worst WC"
close $channel
report_checks -path_delay max -corner WC -format end -no_line_splits -group_path_count 1 >> $figures
set channel [open $figures a]
section $channel "setup failing WC"
close $channel
report_checks -path_delay max -corner WC -format end -no_line_splits -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0 >> $figures
set channel [open $figures a]
section $channel "hold worst BC"
close $channel
report_checks -path_delay min -corner BC -format end -no_line_splits -group_path_count 1 >> $figures
set channel [open $figures a]
section $channel "hold failing BC"
close $channel
report_checks -path_delay min -corner BC -format end -no_line_splits -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0 >> $figures

set channel [open $figures a]
section $channel "area"
set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}
set cell_count 0
set macro_count 0
foreach instance [[ord::get_db_block] getInsts] {
  set type [[$instance getMaster] getType]
  if {[lsearch -exact $physical_types $type] >= 0} {
    continue
  }
  incr cell_count
  if {[[$instance getMaster] isBlock]} {
    incr macro_count
  }
}
puts $channel "cells $cell_count"
puts $channel "macros $macro_count"
close $channel
report_design_area >> $figures
set channel [open $figures a]
section $channel "end"
close $channel
