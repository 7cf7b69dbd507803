# =============================================================================
# signoff.tcl : routed nets, router DRC and slack per corner of one layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# A re-time names the current project SDC, copied beside the layout
if {[info exists ::env(SIGNOFF_SDC)]} {
  load_design 6_final.odb $::env(SIGNOFF_SDC)
} else {
  load_design 6_final.odb 6_final.sdc
}
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "parasitics spef"
} else {
  estimate_parasitics -global_routing
  puts "parasitics global_route"
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "nets $signal unrouted $unrouted"

# Standard cells without fill, tap and other physical-only masters
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "CORE"} {
    incr cells
  }
}
puts "cells $cells"

# Setup and hold at both corners
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "slack $check $corner none"
      continue
    }
    puts [format "slack %s %s %.1f" $check $corner [get_property [lindex $paths 0] slack]]
  }
}
