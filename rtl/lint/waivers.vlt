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

// The slot count of the completion buffer defaults to the package constant of
// the same name and is lowered only for the formal proofs
lint_off -rule VARHIDDEN -file "*/aks_cpl_buf.sv" -match "*'SLOT_*"
lint_off -rule VARHIDDEN -file "*/aks_cb_reissue.sv" -match "*'SLOT_*"
