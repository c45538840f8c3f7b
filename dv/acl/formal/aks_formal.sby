# ============================================================================
# aks_formal.sby
# Proofs of the hit counters and the priority resolver
# ============================================================================

[tasks]
count_e8      count count_prove
resolve_e8    resolve resolve_e8 resolve_prove
resolve_e16   resolve resolve_e16 resolve_prove
cover_count   count cover
cover_resolve resolve resolve_e8 cover

[options]
~cover: mode prove
count_prove: depth 3
resolve_prove: depth 6
cover: mode cover
cover_count: depth 24
cover_resolve: depth 40
resolve: multiclock on
# Wall-clock limit, wide because make ci runs every proof beside the
# simulations and a cover that needs two minutes alone can take five
timeout 1200

[engines]
smtbmc bitwuzla

[script]
count: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_acl_pkg.sv aks_ram_1r1w.sv aks_acl_count.sv aks_fv_count.sv --top aks_fv_count -G ENTRY_COUNT=8
count: prep -top aks_fv_count
resolve: read_verilog -formal -sv aks_fv_clock.sv
resolve_e8: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_acl_pkg.sv aks_clock_gate.sv aks_acl_tree_stage.sv aks_acl_resolve.sv aks_fv_resolve.sv --top aks_fv_resolve -G ENTRY_COUNT=8 -G BANK_COUNT=2
resolve_e16: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_acl_pkg.sv aks_clock_gate.sv aks_acl_tree_stage.sv aks_acl_resolve.sv aks_fv_resolve.sv --top aks_fv_resolve -G ENTRY_COUNT=16 -G BANK_COUNT=2
resolve: prep -top aks_fv_resolve
resolve: clk2fflogic -nopeepopt

[files]
${AKS_ROOT}/rtl/common/aks_assert.svh
${AKS_ROOT}/rtl/acl/aks_acl_pkg.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_clock_gate.sv
${AKS_ROOT}/rtl/acl/aks_acl_count.sv
${AKS_ROOT}/rtl/acl/aks_acl_tree_stage.sv
${AKS_ROOT}/rtl/acl/aks_acl_resolve.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_clock.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_count.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_resolve.sv
