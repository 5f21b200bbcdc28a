proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# file lists as the other tools read them, paths from the current folder
proc read_file_list {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  set options {}
  set sources {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      +incdir+* {
        foreach folder [lrange [split $word +] 2 end] {
          if {$folder ne ""} { lappend options -include $folder }
        }
      }
      +define+* {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend options -define $define }
        }
      }
      -I* { lappend options -include [string range $word 2 end] }
      -D* { lappend options -define [string range $word 2 end] }
      -f {
        incr index
        lassign [read_file_list [lindex $words $index]] more_options more_sources
        lappend options {*}$more_options
        lappend sources {*}$more_sources
      }
      [-+]* { error "synth.tcl: $path: cannot read $word" }
      default { lappend sources $word }
    }
  }
  return [list $options $sources]
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

set_thread_count [setting SYNTH_THREADS]
read_liberty -dont_use [setting SYNTH_DONT_USE] {*}[setting SYNTH_LIBERTY]

set read_options [list -top $top]
set sources {}
foreach list [setting SYNTH_FILE_LISTS] {
  lassign [read_file_list $list] options list_sources
  lappend read_options {*}$options
  lappend sources {*}$list_sources
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend read_options -parameter $parameter
  }
}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend read_options -define $define
  }
}
read_rtl {*}$read_options {*}$sources
set_reset_inputs [setting SYNTH_RESET]
set_design_rules -same_polarity
read_sdc [setting SYNTH_SDC]

# inner stages guide the equivalence check
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

report_results > $out/results.txt
report_checks -path_count 20 > $out/timing.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/area.txt
report_memories > $out/memories.txt
report_check_types -violators > $out/design_rules.txt
write_netlist $out/$top.v

# The estimate of the layout decides, as report_checks times ideal clocks and
# unbuffered nets. A missed clock or an untimed design fails the run.
set channel [open $out/estimate.txt]
set slacks [regexp -all -inline {slack (-?[0-9.]+)} [read $channel]]
close $channel
if {[llength $slacks] == 0} {
  puts stderr "synth.tcl: no path of $top is timed"
  exit 1
}
set slack 1e30
foreach {match value} $slacks {
  set slack [expr {min($slack, $value)}]
}
puts "worst slack by the estimate of the layout: $slack ps"
if {$slack < 0} {
  puts stderr "synth.tcl: the clock is missed by [expr {-$slack}] ps"
  exit 1
}
