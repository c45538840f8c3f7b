# ============================================================================
# aks_formal_top.sby
# Proofs of ACL bubble order, result and status flow
# ============================================================================

[tasks]
acl_order        order prove
acl_status       status prove
acl_gate         gate
cover_acl_order  order cover
cover_acl_status status cover
cover_acl_gate   gate cover

[options]
prove: mode prove
order: depth 8
acl_status: depth 12
gate: multiclock on
acl_gate: mode prove
cover: mode cover
cover_acl_order: depth 20
cover_acl_status: depth 40
cover_acl_gate: depth 12
# Wall-clock limit, wide because make ci runs every proof beside the
# simulations and a cover that needs two minutes alone can take five
timeout 1200

[engines]
prove: smtbmc bitwuzla
acl_gate: abc pdr
cover: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_acl_pkg.sv aks_fifo.sv aks_bubble_intake.sv aks_ram_1rw.sv aks_clock_gate.sv aks_acl_intake.sv aks_acl_bank.sv aks_acl_match.sv aks_acl_tree_stage.sv aks_acl_resolve.sv aks_acl_result.sv aks_fv_acl_order.sv --top aks_fv_acl_order -G ENTRY_COUNT=8 -G BANK_COUNT=2
order: prep -top aks_fv_acl_order
status: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_acl_pkg.sv aks_fifo.sv aks_bubble_intake.sv aks_cmd_queue.sv aks_status_fifo.sv aks_ram_1r1w.sv aks_ram_1rw.sv aks_clock_gate.sv aks_acl_intake.sv aks_acl_bank.sv aks_acl_match.sv aks_acl_tree_stage.sv aks_acl_resolve.sv aks_acl_result.sv aks_acl_count.sv aks_acl_update.sv aks_fv_acl_status.sv --top aks_fv_acl_status -G ENTRY_COUNT=8 -G BANK_COUNT=2
status: prep -top aks_fv_acl_status
~gate: flatten
~gate: select -assert-count 16 t:$dlatch
~gate: simplemap t:$logic_and
~gate: formalff -declockgate
~gate: opt_clean
~gate: select -assert-none t:$dlatch
~gate: opt -full
~gate: opt_dff -sat
~gate: memory_map
~gate: opt -full
~gate: opt_dff -sat
~gate: opt_clean
gate: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_clock_gate.sv aks_fv_acl_gate.sv --top aks_fv_acl_gate
gate: prep -top aks_fv_acl_gate
gate: select -assert-count 1 t:$dlatch

[files]
${AKS_ROOT}/rtl/common/aks_assert.svh
${AKS_ROOT}/rtl/acl/aks_acl_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_bubble_intake.sv
${AKS_ROOT}/rtl/common/aks_cmd_queue.sv
${AKS_ROOT}/rtl/common/aks_status_fifo.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/common/aks_clock_gate.sv
${AKS_ROOT}/rtl/acl/aks_acl_intake.sv
${AKS_ROOT}/rtl/acl/aks_acl_bank.sv
${AKS_ROOT}/rtl/acl/aks_acl_match.sv
${AKS_ROOT}/rtl/acl/aks_acl_tree_stage.sv
${AKS_ROOT}/rtl/acl/aks_acl_resolve.sv
${AKS_ROOT}/rtl/acl/aks_acl_result.sv
${AKS_ROOT}/rtl/acl/aks_acl_count.sv
${AKS_ROOT}/rtl/acl/aks_acl_update.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_acl_order.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_acl_status.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_acl_gate.sv
