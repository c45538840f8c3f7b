// ============================================================================
// waivers.vlt
// Lint waivers of every block, each with its reason
// ============================================================================

`verilator_config

// The reset is asynchronous in every flop and also the disable condition of
// the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
