# ============================================================================
# aks_formal.sby
# Proofs of the primitives and the update side
# ============================================================================

[tasks]
fifo_d4       fifo pdr
fifo_d3       fifo pdr
reg_slice     pdr
id_pool       induction
rr_arb_n4     rr_arb pdr
rr_arb_n3     rr_arb pdr
rr_arb_take   rr_arb induction
epoch_order   pdr
epoch_retire  retire retire_prove
group_own     own pdr
rw_range      range range_prove
rw_context    context context_prove
cover_fifo    fifo cover
cover_slice   reg_slice cover
cover_pool    id_pool cover
cover_arb     rr_arb cover
cover_epoch   epoch_order cover
cover_retire  retire cover
cover_own     own cover
cover_range   range cover
cover_context context cover

[options]
~cover: mode prove
induction: depth 10
retire_prove: depth 6
range_prove: depth 4
context_prove: depth 2
cover: mode cover
cover: depth 24
~epoch_order: timeout 300
epoch_order: timeout 900
epoch_retire: timeout 600
group_own: timeout 600

[engines]
pdr: abc pdr
induction: smtbmc yices
retire_prove: smtbmc bitwuzla
range_prove: smtbmc yices
context_prove: smtbmc yices
cover: smtbmc yices

[script]
fifo_d4: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_fifo.sv aks_fv_fifo.sv --top aks_fv_fifo -G DEPTH=4
fifo_d3: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_fifo.sv aks_fv_fifo.sv --top aks_fv_fifo -G DEPTH=3
cover_fifo: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_fifo.sv aks_fv_fifo.sv --top aks_fv_fifo -G DEPTH=3
fifo: prep -top aks_fv_fifo
fifo: memory_map
reg_slice: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_reg_slice.sv aks_fv_reg_slice.sv --top aks_fv_reg_slice
reg_slice: prep -top aks_fv_reg_slice
id_pool: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_find_first.sv aks_rs_id_pool.sv aks_fv_id_pool.sv --top aks_fv_id_pool
id_pool: prep -top aks_fv_id_pool
rr_arb_n4: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_rr_arb.sv aks_fv_rr_arb.sv --top aks_fv_rr_arb -G N=4
rr_arb_n3: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_rr_arb.sv aks_fv_rr_arb.sv --top aks_fv_rr_arb -G N=3
rr_arb_take: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_rr_arb.sv aks_fv_rr_arb.sv --top aks_fv_rr_arb -G N=4 -G TAKE_ALWAYS=1
cover_arb: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_rr_arb.sv aks_fv_rr_arb.sv --top aks_fv_rr_arb -G N=4
rr_arb: prep -top aks_fv_rr_arb
epoch_order: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_epoch_tracker.sv aks_fv_epoch_order.sv --top aks_fv_epoch_order
epoch_order: prep -top aks_fv_epoch_order
epoch_retire: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_epoch_tracker.sv aks_fv_epoch_retire.sv --top aks_fv_epoch_retire -G EPOCH_W=12 -G SLOTS_PER_STREAM=1024
cover_retire: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_epoch_tracker.sv aks_fv_epoch_retire.sv --top aks_fv_epoch_retire -G EPOCH_W=6 -G SLOTS_PER_STREAM=8
retire: prep -top aks_fv_epoch_retire
own: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_find_first.sv aks_rr_arb.sv aks_ram_1rw.sv aks_group_alloc.sv aks_epoch_tracker.sv aks_fv_group_own.sv --top aks_fv_group_own
own: prep -top aks_fv_group_own
own: memory_map
range: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_rw_pkg.sv aks_rw_issue.sv aks_fv_rw_range.sv --top aks_fv_rw_range
range: prep -top aks_fv_rw_range
context: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_rw_pkg.sv aks_find_first.sv aks_rw_context.sv aks_fv_rw_context.sv --top aks_fv_rw_context
context: prep -top aks_fv_rw_context

[files]
${AKS_ROOT}/rtl/common/aks_assert.svh
${AKS_ROOT}/rtl/lpm/aks_lpm_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_reg_slice.sv
${AKS_ROOT}/rtl/common/aks_rr_arb.sv
${AKS_ROOT}/rtl/common/aks_find_first.sv
${AKS_ROOT}/rtl/lpm/aks_rs_id_pool.sv
${AKS_ROOT}/rtl/lpm/aks_epoch_tracker.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/lpm/aks_group_alloc.sv
${AKS_ROOT}/rtl/lpm/aks_rw_pkg.sv
${AKS_ROOT}/rtl/lpm/aks_rw_issue.sv
${AKS_ROOT}/rtl/lpm/aks_rw_context.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_fifo.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_reg_slice.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_id_pool.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_rr_arb.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_epoch_order.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_epoch_retire.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_group_own.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_rw_range.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_rw_context.sv
