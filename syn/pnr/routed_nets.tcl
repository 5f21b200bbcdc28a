# wiring of every net in the final DEF
set layout $::env(RESULTS_DIR)/6_final.def
set report $::env(REPORTS_DIR)/6_routed_nets.rpt
file delete -force $report

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
if {[info exists ::env(ADDITIONAL_LEFS)]} {
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
}
read_def $layout

set block [ord::get_db_block]
if {[$block getName] ne $::env(DESIGN_NAME)} {
  error "$layout holds [$block getName], not $::env(DESIGN_NAME)"
}
if {[llength [$block getInsts]] == 0} {
  error "$layout places no instance"
}

# nets of two or more pins without wire
set signal_count 0
set few_pins 0
set abutted 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  incr signal_count
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    incr few_pins
    continue
  }
  set wire [$net getWire]
  if {$wire ne "NULL" && [$wire count] > 0} {
    continue
  }
  if {[$net isConnectedByAbutment]} {
    incr abutted
    continue
  }
  lappend unrouted [$net getName]
}
if {$signal_count == 0} {
  error "$layout has no signal net"
}

# cross-check by design_is_routed
set routed [design_is_routed]
if {$routed != ([llength $unrouted] == 0)} {
  error "design_is_routed gives $routed, but [llength $unrouted] nets have no wire"
}

set channel [open $report w]
puts $channel "section routed nets"
puts $channel "layout [file tail $layout]"
puts $channel "signal nets $signal_count"
puts $channel "fewer than two pins $few_pins"
puts $channel "joined by abutment $abutted"
puts $channel "unrouted [llength $unrouted]"
puts $channel "section unrouted"
foreach name [lsort $unrouted] {
  puts $channel $name
}
puts $channel "section end"
close $channel
puts "routed nets: $signal_count signal nets, [llength $unrouted] unrouted"
