set figures $::env(REPORTS_DIR)/6_corner_figures.rpt
set channel [open $figures w]
close $channel

proc section {figures title} {
  set channel [open $figures a]
  puts $channel "section $title"
  close $channel
}

# worst endpoint per path group, then every failing endpoint, for each check at each corner
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    section $figures "$check worst $corner"
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits -group_path_count 1 >> $figures
    section $figures "$check failing $corner"
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 >> $figures
  }
}

section $figures "area"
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
set channel [open $figures a]
puts $channel "cells $cell_count"
puts $channel "macros $macro_count"
close $channel
report_design_area >> $figures
section $figures "end"
