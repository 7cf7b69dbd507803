// =============================================================================
// wtt_tb.vlt : Verilator waivers of the testbench
// =============================================================================
`verilator_config

// Bench tasks are compiled once as called functions (no_inline_task) rather
// than copied into every caller, which took the generated C++ from 86 MB to
// 21 MB. They read and write bench and node state, which Verilator reports as
// IMPURE, so the warning is waived for the bench files only.
lint_off -rule IMPURE -file "*dv/*"
