# =============================================================================
# constraints.sdc : clocks and port delays for wtt_core (ps)
# =============================================================================

# Clocks
set clk_period   1875.0
set dmtd_period  [expr {1875.0 * 16385.0 / 16384.0}]
set pclk_period  5000.0

create_clock -name clk      -period $clk_period  [get_ports clk]
create_clock -name rx_clk0  -period $clk_period  [get_ports {rx_clk[0]}]
create_clock -name rx_clk1  -period $clk_period  [get_ports {rx_clk[1]}]
create_clock -name dmtd_clk -period $dmtd_period [get_ports dmtd_clk]
create_clock -name pclk     -period $pclk_period [get_ports pclk]

# Every crossing goes through a synchronizer or handshake wrapper, and the
# DDMTD samplers take clk and rx_clk as data on purpose, so the domains are
# timed only within themselves.
set_clock_groups -asynchronous \
  -group {clk} -group {rx_clk0} -group {rx_clk1} -group {dmtd_clk} -group {pclk}

# Port delays: 20 % of the period as maximum, 5 % as minimum
proc port_delays {clock period ins outs} {
  set max [expr {0.20 * $period}]
  set min [expr {0.05 * $period}]
  if {[llength $ins] > 0} {
    set_input_delay  -clock $clock -max $max $ins
    set_input_delay  -clock $clock -min $min $ins
  }
  if {[llength $outs] > 0} {
    set_output_delay -clock $clock -max $max $outs
    set_output_delay -clock $clock -min $min $outs
  }
}

port_delays clk $clk_period \
  [get_ports {rst_n user_tx_data* user_tx_k*}] \
  [get_ports {pcs_tx_data* pcs_tx_k* dac_word* dac_load pps_out pps_delay_code*}]

port_delays pclk $pclk_period \
  [get_ports {presetn paddr* psel penable pwrite pwdata* pstrb* pprot*}] \
  [get_ports {prdata* pready pslverr irq}]

port_delays dmtd_clk $dmtd_period [get_ports dmtd_rst_n] {}

foreach p {0 1} {
  port_delays rx_clk$p $clk_period \
    [get_ports [list "rx_rst_n\[$p\]" "pcs_rx_data\[$p\]*" "pcs_rx_k\[$p\]*" \
      "pcs_rx_code_err\[$p\]*" "pcs_rx_aligned\[$p\]" "pcs_rx_bitslip\[$p\]*"]] \
    [get_ports [list "user_rx_data\[$p\]*" "user_rx_k\[$p\]*" "user_rx_link_up\[$p\]"]]
}

# Event inputs are asynchronous and enter through bit synchronizers
set_false_path -from [get_ports ev_in*]
