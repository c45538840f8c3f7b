// ============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// The reset is asynchronous in every flop and also the disable condition of
// the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Package constants serve every unit and the testbench, not each build
lint_off -rule UNUSEDPARAM -file "*/aks_lpm_pkg.sv"
