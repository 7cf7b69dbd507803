# =============================================================================
# constraints.sdc : clocks and port delays for wtt_core and its units (ps)
# =============================================================================

# Clocks
set clk_period   1875.0
set dmtd_period  [expr {1875.0 * 16385.0 / 16384.0}]
set pclk_period  5000.0

# The same file serves the core and each unit laid out alone, so a clock is
# created only where its port exists.
proc clock_on_port {name port period} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    return ""
  }
  create_clock -name $name -period $period $ports
  return $name
}

set clocks {}
foreach {name port period} [list \
  clk      clk         $clk_period \
  rx_clk   rx_clk      $clk_period \
  rx_clk0  {rx_clk[0]} $clk_period \
  rx_clk1  {rx_clk[1]} $clk_period \
  dmtd_clk dmtd_clk    $dmtd_period \
  pclk     pclk        $pclk_period] {
  set made [clock_on_port $name $port $period]
  if {$made ne ""} {
    lappend clocks $made
  }
}

# A clock made on a whole bus gives way to those made on its bits
set clocks [lmap clock $clocks {
  if {[llength [get_clocks -quiet $clock]] == 0} {
    continue
  }
  set clock
}]

# Port domains
proc port_clock {name} {
  set base [regsub {\[.*$} $name {}]
  if {[regexp {^(presetn|paddr|psel|penable|pwrite|pwdata|pstrb|pprot|prdata|pready|pslverr|irq)$} $base]} {
    return pclk
  }
  if {$base eq "dmtd_rst_n"} {
    return dmtd_clk
  }
  if {[regexp {^(rx_rst_n|pcs_rx_.*|user_rx_.*|merger_framer_event_ack)$} $base]} {
    if {[llength [get_clocks -quiet rx_clk]] > 0} {
      return rx_clk
    }
    # Per-port buses of the core are packed, so the port is the bit index
    # divided by the width of one port's field.
    if {[llength [get_clocks -quiet rx_clk0]] > 0} {
      set width [llength [get_ports "$base\[*\]"]]
      regexp {\[([0-9]+)\]$} $name -> bit
      return "rx_clk[expr {$bit / ($width / 2)}]"
    }
  }
  return clk
}

# Every crossing goes through a synchronizer or handshake wrapper, and the
# DDMTD samplers take clk and rx_clk as data on purpose, so the domains are
# timed only within themselves. The nets that the timestamps are made of get
# bounds of their own at the end of this file.

# Port delays: 20 % of the period as maximum, 5 % as minimum. Inside the
# core a unit's ports face flops of other units on the same clock tree, so
# the delays are taken from a virtual copy of each clock that carries the
# tree's insertion delay (150 to 180 ps at the slow corner on the merger).
# Without it a unit that registers a wide input bus directly needs a hold
# buffer on every bit, which the core itself never needs.
# The insertion delay is given as source latency, because clock-tree
# synthesis marks every clock propagated, virtual ones included, and a
# propagated clock drops its ideal network latency.
set io_latency 200.0
set periods [dict create clk $clk_period rx_clk $clk_period rx_clk0 $clk_period \
  rx_clk1 $clk_period dmtd_clk $dmtd_period pclk $pclk_period]
foreach clock $clocks {
  create_clock -name v_$clock -period [dict get $periods $clock]
  set_clock_latency -source $io_latency [get_clocks v_$clock]
}

# In the whole core each receive clock pairs with clk through bounds
# instead of a group, because the event toggle and bus between them get
# bounds of their own and OpenSTA drops every path between asynchronous
# groups, path delays included. Every other crossing of these pairs ends in
# a synchronizer or in a handshake register held stable, which one clk
# period covers.
set bounded_pairs {{clk rx_clk0} {clk rx_clk1}}
for {set first 0} {$first < [llength $clocks]} {incr first} {
  for {set second [expr {$first + 1}]} {$second < [llength $clocks]} {incr second} {
    set pair [list [lindex $clocks $first] [lindex $clocks $second]]
    set sides {}
    foreach clock $pair {
      lappend sides [get_clocks [list $clock v_$clock]]
    }
    if {[lsort $pair] ni $bounded_pairs} {
      set_clock_groups -asynchronous -group [lindex $sides 0] -group [lindex $sides 1]
      continue
    }
    foreach {from to} [list {*}$sides {*}[lreverse $sides]] {
      set_max_delay -ignore_clock_latency $clk_period -from $from -to $to
      set_min_delay -ignore_clock_latency 0.0 -from $from -to $to
    }
  }
}

# The ports of the timestamp nets get path delays of their own below
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[regsub {\[.*$} $name {}] in {clk rx_clk dmtd_clk pclk clk_sample rx_clk_sample
    framer_merger_event_toggle framer_merger_event}} {
    continue
  }

  # Event inputs are asynchronous and enter through bit synchronizers
  if {[regexp {^ev_in} $name]} {
    set_false_path -from $port
    continue
  }

  set clock [port_clock $name]
  if {[llength [get_clocks -quiet $clock]] == 0} {
    set clock clk
  }
  set period [dict get $periods $clock]
  set max [expr {0.20 * $period}]
  set min [expr {0.05 * $period}]
  if {[get_property $port direction] eq "input"} {
    set_input_delay -clock v_$clock -max $max $port
    set_input_delay -clock v_$clock -min $min $port
  } else {
    set_output_delay -clock v_$clock -max $max $port
    set_output_delay -clock v_$clock -min $min $port
  }
}

# =============================================================================
# Timestamp nets
# =============================================================================

# The DDMTD samplers and the framer's event toggle and bus cross clock
# domains, so the groups above leave them untimed. They are bounded here,
# because their delays enter the fine phase and the merger's choice of
# capture.

# Budget (ps). A bound holds the capture flop's library setup or hold time.
array set stamp_budget {
  sampler_max    60.0
  sampler_min   -50.0
  sampler_match   4.0
  sampler_error  10.0
  toggle_max    280.0
  bus_max      1875.0
  event_min       0.0
  framer_max    180.0
  framer_min     30.0
  merger_toggle  70.0
  merger_bus   1600.0
  launch_skew    40.0
  capture_skew   40.0
}

# Registers by role and port ("-" in a unit laid out alone)
proc stamp_find {} {
  set roles {
    sampler_clk {u_channel_local/u_sync_sample\.sync_stage_q\[0\]\$}
    sampler_rx  {u_channel_rx/u_sync_sample\.sync_stage_q\[0\]\$}
    toggle      {u_rx/framer_merger_event_toggle\$}
    bus         {u_rx/framer_merger_event\[[0-9]+\]\$}
    input       {u_rx/char_s0\[}
    rise        {u_sync_rise\.sync_stage_q\[0\]\$}
    fall        {u_sync_fall\.sync_stage_q\[0\]\$}
  }
  set found [dict create]
  foreach cell [all_registers -edge_triggered] {
    set name [get_full_name $cell]
    foreach {role pattern} $roles {
      if {[regexp $pattern $name]} {
        if {![regexp {g_port\[([0-9]+)\]} $name -> port]} {
          set port -
        }
        dict lappend found "$role $port" $cell
      }
    }
  }
  return $found
}

proc stamp_cells {role port} {
  global stamp_registers
  if {[dict exists $stamp_registers "$role $port"]} {
    return [dict get $stamp_registers "$role $port"]
  }
  return {}
}

proc stamp_pins {cells pin} {
  set pins {}
  foreach cell $cells {
    foreach candidate [get_pins -of_objects $cell] {
      if {[get_property $candidate lib_pin_name] eq $pin} {
        lappend pins $candidate
      }
    }
  }
  return $pins
}

set stamp_registers [stamp_find]

# DDMTD samplers, laid out alone. The sample ports carry clk and rx_clk[p]
# as data. Their matching is checked in sign-off, and the minimum is below
# any hold time, because a hold buffer on one sampler alone would add to
# its difference.
foreach {port sample} {- clk_sample 0 {rx_clk_sample[0]} 1 {rx_clk_sample[1]}} {
  set role [expr {$port eq "-" ? "sampler_clk" : "sampler_rx"}]
  set pins [stamp_pins [stamp_cells $role $port] D]
  set ports [get_ports -quiet $sample]
  if {[llength $pins] == 0 || [llength $ports] == 0} {
    continue
  }
  set_max_delay -ignore_clock_latency $stamp_budget(sampler_max) -from $ports -to $pins
  set_min_delay -ignore_clock_latency $stamp_budget(sampler_min) -from $ports -to $pins
}

# Framer laid out alone: event registers to their ports
set toggle_port [get_ports -quiet framer_merger_event_toggle]
set bus_ports {}
foreach port [get_ports -quiet framer_merger_event*] {
  if {[get_full_name $port] ne "framer_merger_event_toggle"} {
    lappend bus_ports $port
  }
}
set toggle_cells [stamp_cells toggle -]
set bus_cells [stamp_cells bus -]
if {[llength $toggle_cells] > 0 && [llength $toggle_port] > 0} {
  foreach {cells ports} [list $toggle_cells $toggle_port $bus_cells $bus_ports] {
    set_max_delay -ignore_clock_latency $stamp_budget(framer_max) -from $cells -to $ports
    set_min_delay -ignore_clock_latency $stamp_budget(framer_min) -from $cells -to $ports
  }
}

# Merger laid out alone: event ports to the rising and falling captures and
# to the flops that take the event. The framer's minimum is taken off the
# minimum, because its registers lie in front of these ports.
set capture_pins [stamp_pins [concat [stamp_cells rise -] [stamp_cells fall -]] D]
if {[llength $capture_pins] > 0 && [llength $toggle_port] > 0} {
  set_max_delay -ignore_clock_latency $stamp_budget(merger_toggle) -from $toggle_port \
    -to $capture_pins
  set_max_delay -ignore_clock_latency $stamp_budget(merger_bus) -from $bus_ports
  set merger_min [expr {$stamp_budget(event_min) - $stamp_budget(framer_min)}]
  set_min_delay -ignore_clock_latency $merger_min -from [concat $toggle_port $bus_ports]
}

# Whole core: event registers to the merger
foreach port {0 1} {
  set toggle_cells [stamp_cells toggle $port]
  set capture_pins [stamp_pins [concat [stamp_cells rise $port] [stamp_cells fall $port]] D]
  if {[llength $toggle_cells] == 0 || [llength $capture_pins] == 0} {
    continue
  }
  set bus_cells [stamp_cells bus $port]
  set_max_delay -ignore_clock_latency $stamp_budget(toggle_max) -from $toggle_cells \
    -to $capture_pins
  set_max_delay -ignore_clock_latency $stamp_budget(bus_max) -from $bus_cells \
    -to [get_clocks clk]
  foreach {cells to} [list $toggle_cells $capture_pins $bus_cells [get_clocks clk]] {
    set_min_delay -ignore_clock_latency $stamp_budget(event_min) -from $cells -to $to
  }
}
