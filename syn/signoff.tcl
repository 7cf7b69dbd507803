# =============================================================================
# signoff.tcl : routing, DRC, slack and timestamp nets of one layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# The project SDC is copied beside the layout, because the timestamp checks
# take their registers and budget from it
load_design 6_final.odb $::env(SIGNOFF_SDC)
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

# =============================================================================
# Timestamp nets
# =============================================================================

# Each check prints one line per corner:
#   stamp <check> <port> <corner> <value> <bound> PASS|FAIL
# A check whose pins or paths are missing prints "none" as its value and
# fails.

proc stamp_ps {seconds} {
  return [expr {$seconds * 1e12}]
}

proc stamp_print {check port corner value bound pass} {
  if {$value eq "none"} {
    puts [format "stamp %s %s %s none %.1f FAIL" $check $port $corner $bound]
  } else {
    puts [format "stamp %s %s %s %.1f %.1f %s" $check $port $corner $value $bound \
      [expr {$pass ? "PASS" : "FAIL"}]]
  }
}

# Worst path-delay check between two pin sets. The bound is read back from
# the check, so it is the one the SDC gave.
proc stamp_bound {check port corner delay from to} {
  set bound 0.0
  set value none
  set pass 0
  if {[llength $from] > 0} {
    set args [list -path_delay $delay -scenes $corner -from $from -group_path_count 1 \
      -sort_by_slack]
    if {[llength $to] > 0} {
      lappend args -to $to
    }
    foreach path [find_timing_paths {*}$args] {
      if {![$path is_path_delay]} {
        continue
      }
      set margin [stamp_ps [$path margin]]
      set arrival [stamp_ps [$path data_arrival_time]]
      set required [stamp_ps [$path data_required_time]]
      if {$delay eq "max"} {
        set bound [expr {$required + $margin}]
        set value [expr {$arrival + $margin}]
      } else {
        set bound [expr {$required - $margin}]
        set value [expr {$arrival - $margin}]
      }
      set pass [expr {[stamp_ps [$path slack]] >= 0.0}]
      break
    }
  }
  stamp_print $check $port $corner $value $bound $pass
}

# Clock network delay to a register, late or early, read as the capture
# clock of a check at its D pin (the hold check takes the late clock)
proc stamp_latency {cell corner timing} {
  set pins [stamp_pins $cell D]
  if {[llength $pins] == 0} {
    return none
  }
  set delay [expr {$timing eq "late" ? "min" : "max"}]
  foreach path [find_timing_paths -path_delay $delay -scenes $corner -to $pins] {
    if {[$path is_check] || [$path is_path_delay]} {
      return [stamp_ps [$path target_clk_delay]]
    }
  }
  return none
}

# Arrival of a rising edge at a pin, from a port that is unclocked or whose
# clock reaches the pin as data
proc stamp_arrival {port pin corner delay} {
  if {[llength $port] == 0 || [llength $pin] == 0} {
    return none
  }
  set args [list -path_delay $delay -scenes $corner -from $port -rise_to $pin]
  set path [lindex [find_timing_paths {*}$args] 0]
  if {$path eq ""} {
    set path [lindex [find_timing_paths -unconstrained {*}$args] 0]
  }
  if {$path eq ""} {
    return none
  }
  return [stamp_ps [$path data_arrival_time]]
}

# Largest skew between one register and a set of others, both late and early
proc stamp_skew {check port corner cell others bound} {
  set worst none
  foreach timing {late early} {
    set reference [stamp_latency $cell $corner $timing]
    foreach other $others {
      set latency [stamp_latency $other $corner $timing]
      if {$reference eq "none" || $latency eq "none"} {
        stamp_print $check $port $corner none $bound 0
        return
      }
      set skew [expr {$reference - $latency}]
      if {$worst eq "none" || abs($skew) > abs($worst)} {
        set worst $skew
      }
    }
  }
  if {$worst eq "none"} {
    stamp_print $check $port $corner none $bound 0
    return
  }
  stamp_print $check $port $corner $worst $bound [expr {abs($worst) <= $bound}]
}

# Difference of two sampler arrivals, each less the latency of its reference
# register ("-" for none)
proc stamp_match {check port corner rx clock bound} {
  set worst none
  foreach {delay timing} {max late min early} {
    set terms {}
    foreach side [list $rx $clock] {
      lassign $side sample pin reference
      set arrival [stamp_arrival $sample $pin $corner $delay]
      set latency 0.0
      if {$reference ne "-"} {
        set latency [stamp_latency $reference $corner $timing]
      }
      if {$arrival eq "none" || $latency eq "none"} {
        stamp_print $check $port $corner none $bound 0
        return
      }
      lappend terms [expr {$arrival - $latency}]
    }
    set difference [expr {[lindex $terms 0] - [lindex $terms 1]}]
    if {$worst eq "none" || abs($difference) > abs($worst)} {
      set worst $difference
    }
  }
  stamp_print $check $port $corner $worst $bound [expr {abs($worst) <= $bound}]
}

proc stamp_port_indices {base} {
  set indices {}
  foreach port [get_ports -quiet $base*] {
    if {[regexp "^$base\\\[(\[0-9\]+)\\\]\$" [get_full_name $port] -> index]} {
      lappend indices $index
    }
  }
  return [lsort -integer $indices]
}

set design $::env(DESIGN_NAME)
set corners $::env(CORNERS)
set checks 0
switch $design {
  wtt_ddmtd {
    set ports [stamp_port_indices rx_clk_sample]
    set checks [expr {[llength $corners] * (3 * [llength $ports] + 2)}]
  }
  wtt_framer - wtt_merger {
    set checks [expr {[llength $corners] * 5}]
  }
  wtt_core {
    set ports [stamp_port_indices rx_clk]
    set checks [expr {[llength $corners] * 7 * [llength $ports]}]
  }
}
puts "stamp expected $checks"

foreach corner $corners {
  switch $design {
    wtt_ddmtd {
      # Sample ports to the first sampler stage, and each port's difference
      set clock_pin [stamp_pins [stamp_cells sampler_clk -] D]
      set clock_port [get_ports -quiet clk_sample]
      foreach delay {max min} {
        stamp_bound sampler_$delay clk $corner $delay $clock_port $clock_pin
      }
      foreach port $ports {
        set rx_pin [stamp_pins [stamp_cells sampler_rx $port] D]
        set rx_port [get_ports -quiet "rx_clk_sample\[$port\]"]
        foreach delay {max min} {
          stamp_bound sampler_$delay $port $corner $delay $rx_port $rx_pin
        }
        stamp_match sampler_match $port $corner [list $rx_port $rx_pin -] \
          [list $clock_port $clock_pin -] $stamp_budget(sampler_match)
      }
    }
    wtt_framer {
      set toggle [stamp_cells toggle -]
      set toggle_port [get_ports -quiet framer_merger_event_toggle]
      foreach delay {max min} {
        stamp_bound toggle_$delay - $corner $delay $toggle $toggle_port
        stamp_bound bus_$delay - $corner $delay [stamp_cells bus -] $bus_ports
      }
      stamp_skew launch_skew - $corner $toggle [stamp_cells input -] \
        $stamp_budget(launch_skew)
    }
    wtt_merger {
      set rise [stamp_cells rise -]
      set fall [stamp_cells fall -]
      set toggle_port [get_ports -quiet framer_merger_event_toggle]
      foreach delay {max min} {
        stamp_bound toggle_$delay - $corner $delay $toggle_port \
          [stamp_pins [concat $rise $fall] D]
        stamp_bound bus_$delay - $corner $delay $bus_ports {}
      }
      stamp_skew capture_skew - $corner $fall $rise $stamp_budget(capture_skew)
    }
    wtt_core {
      # Event registers to the merger, clock skews at both ends, and the
      # sampler arrivals against the framer's input register and the
      # merger's rising capture
      set clock_pin [stamp_pins [stamp_cells sampler_clk -] D]
      foreach port $ports {
        set toggle [stamp_cells toggle $port]
        set rise [stamp_cells rise $port]
        set fall [stamp_cells fall $port]
        set input [stamp_cells input $port]
        foreach delay {max min} {
          stamp_bound toggle_$delay $port $corner $delay $toggle \
            [stamp_pins [concat $rise $fall] D]
          stamp_bound bus_$delay $port $corner $delay [stamp_cells bus $port] \
            [get_clocks clk]
        }
        stamp_skew launch_skew $port $corner $toggle $input $stamp_budget(launch_skew)
        stamp_skew capture_skew $port $corner $fall $rise $stamp_budget(capture_skew)
        set rx_pin [stamp_pins [stamp_cells sampler_rx $port] D]
        stamp_match sampler_error $port $corner \
          [list [get_ports "rx_clk\[$port\]"] $rx_pin [lindex $input 0]] \
          [list [get_ports clk] $clock_pin $rise] $stamp_budget(sampler_error)
      }
    }
  }
}
