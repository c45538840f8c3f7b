// ============================================================================
// waivers.vlt
// Lint waivers of Aksu-ECMP, each with its reason
// ============================================================================

`verilator_config

// The package keeps the CRC polynomial in its usual form beside the
// reflected form that the CRC uses, the credit loop that the credit count is
// derived from, and the width of the largest group index, for reference
lint_off -rule UNUSEDPARAM -file "*/aks_ecmp_pkg.sv" -match "*'CRC_POLY'"
lint_off -rule UNUSEDPARAM -file "*/aks_ecmp_pkg.sv" -match "*'CREDIT_LOOP'"
lint_off -rule UNUSEDPARAM -file "*/aks_ecmp_pkg.sv" -match "*'GROUP_INDEX_W'"
