// =============================================================================
// wtt_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Without port 1 the upper halves of the per-port input buses have no reader.
// The ports stay so that every build has the same pin list.
lint_off -rule UNUSEDSIGNAL -file "*/wtt_core.sv" -match "Bits of signal are not used: '*'[*:*]"

// The DDMTD detector and the mergers sample the helper and receive resets as
// data on clk, so that the clk flops they steer never see an asynchronous
// assertion. The same nets reset their own domains.
lint_off -rule SYNCASYNCNET -file "*/wtt_core.sv" -match "*'rx_rst_n'"
lint_off -rule SYNCASYNCNET -file "*/wtt_sync_reset.sv" -match "*u_sync_reset_dmtd.rst_out_q'"

// The APB slave samples the synchronized presetn as data on clk through a bit
// synchronizer, so that its held response is discarded while the pclk side is
// in reset. The same net resets the pclk side.
lint_off -rule SYNCASYNCNET -file "*/wtt_sync_reset.sv" -match "*u_sync_reset_pclk.rst_out_q'"
