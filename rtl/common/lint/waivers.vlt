// ============================================================================
// waivers.vlt
// Lint waivers of every block, each with its reason
// ============================================================================

`verilator_config

// The reset is asynchronous in every flop and also the disable condition of
// the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// The least macro depth defaults to zero, where the depth check of the RAM
// wrapper's macro choice is always true
lint_off -rule UNSIGNED -file "*/aks_ram_1rw.sv" -match "*Comparison is constant*"
