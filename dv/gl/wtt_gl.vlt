// =============================================================================
// wtt_gl.vlt : module inlining of the gate-level bench
// =============================================================================
`verilator_config

// The netlist and its units stay classes of their own, shared by both nodes,
// with the cells inlined into them. With everything inlined into the bench,
// every net carried its whole hierarchical name and each node had its own
// copy of the logic, which gave about 692 MB of C++.
no_inline -module "wtt_core_netlist"
no_inline -module "wtt_*$wtt_core*"
