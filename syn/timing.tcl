# =============================================================================
# timing.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed
set data_pins {}
foreach pin [get_pins -of_objects [all_registers] -filter "direction == input"] {
  set name [get_full_name $pin]
  if {[regexp {/(D|SE|SI)$} $name]} {
    lappend data_pins $pin
  }
}

foreach clock {clk rx_clk0 rx_clk1 dmtd_clk pclk} {
  puts "=== clock $clock"
  set paths [find_timing_paths -path_delay max -to $data_pins -group_path_count 10 \
    -sort_by_slack]
  set count 0
  foreach path $paths {
    set end [get_property $path endpoint]
    set edge [get_property $path endpoint_clock]
    if {[get_name $edge] ne $clock} {
      continue
    }
    if {$count == 0} {
      puts [format "worst_slack %s %.1f" $clock [get_property $path slack]]
    }
    puts [format "path %.1f %s <- %s" [get_property $path slack] [get_full_name $end] \
      [get_full_name [get_property $path startpoint]]]
    incr count
  }
  if {$count == 0} {
    puts "worst_slack $clock none"
  }
}
