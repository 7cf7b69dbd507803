// =============================================================================
// wtt_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Without port 1 the upper halves of the per-port input buses have no reader.
// The ports stay so that every build has the same pin list.
lint_off -rule UNUSEDSIGNAL -file "*/wtt_core.sv" -match "Bits of signal are not used: '*'[*:*]"
