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

# Port domains
proc port_clock {name} {
  set base [regsub {\[.*$} $name {}]
  if {[regexp {^(presetn|paddr|psel|penable|pwrite|pwdata|pstrb|pprot|prdata|pready|pslverr|irq)$} $base]} {
    return pclk
  }
  if {[regexp {^(dmtd_rst_n|clk_sample|rx_clk_sample)$} $base]} {
    return dmtd_clk
  }
  if {[regexp {^(rx_rst_n|pcs_rx_.*|user_rx_.*|framer_merger_event.*|merger_framer_event_ack)$} $base]} {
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
# timed only within themselves.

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
if {[llength $clocks] > 1} {
  set groups {}
  foreach clock $clocks {
    lappend groups -group [list $clock v_$clock]
  }
  set_clock_groups -asynchronous {*}$groups
}

foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[regsub {\[.*$} $name {}] in {clk rx_clk dmtd_clk pclk}} {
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
