// ============================================================================
// waivers.vlt
// Lint waivers of Aksu-LPM, each with its reason
// ============================================================================

`verilator_config

// Package constants serve every unit and the testbench, not each build
lint_off -rule UNUSEDPARAM -file "*/aks_lpm_pkg.sv"

// The slot count of the completion buffer defaults to the package constant of
// the same name and is lowered only for the formal proofs
lint_off -rule VARHIDDEN -file "*/aks_cpl_buf.sv" -match "*'SLOT_*"
lint_off -rule VARHIDDEN -file "*/aks_cb_reissue.sv" -match "*'SLOT_*"
