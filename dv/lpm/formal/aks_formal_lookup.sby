# ============================================================================
# aks_formal_lookup.sby
# Proofs of completion order and read ID lifetime
# ============================================================================

[tasks]
cpl_order_s1  cpl_s1 induction long
cpl_order_s2  cpl_s2 induction long
read_id_n4    read read_n4 induction
read_id_n8    read read_n8 induction
cover_cpl     cpl_s1 cover
cover_read_id read read_n4 cover

[options]
~cover: mode prove
induction: depth 4
cover: mode cover
cover_cpl: depth 20
cover_read_id: depth 12
~long: timeout 400
long: timeout 900

[engines]
cpl_order_s1: smtbmc bitwuzla
cpl_order_s2: smtbmc bitwuzla
cover_cpl: smtbmc yices
read: smtbmc yices

[script]
cpl_s1: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_fifo.sv aks_reg_slice.sv aks_rr_arb.sv aks_ram_1r1w.sv aks_cb_pending.sv aks_cb_reissue.sv aks_cpl_buf.sv aks_fv_cpl_order.sv --top aks_fv_cpl_order -G STREAM_COUNT=1 -G SLOT_COUNT=8
cpl_s2: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_fifo.sv aks_reg_slice.sv aks_rr_arb.sv aks_ram_1r1w.sv aks_cb_pending.sv aks_cb_reissue.sv aks_cpl_buf.sv aks_fv_cpl_order.sv --top aks_fv_cpl_order -G STREAM_COUNT=2 -G SLOT_COUNT=8
cpl_s1: prep -top aks_fv_cpl_order
cpl_s2: prep -top aks_fv_cpl_order
read_n4: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_rw_pkg.sv aks_fifo.sv aks_reg_slice.sv aks_rr_arb.sv aks_find_first.sv aks_rs_id_pool.sv aks_rs_port.sv aks_fv_read_id.sv --top aks_fv_read_id -G ID_COUNT=4 -G QUEUE_DEPTH=2
read_n8: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_lpm_pkg.sv aks_rw_pkg.sv aks_fifo.sv aks_reg_slice.sv aks_rr_arb.sv aks_find_first.sv aks_rs_id_pool.sv aks_rs_port.sv aks_fv_read_id.sv --top aks_fv_read_id -G ID_COUNT=8 -G QUEUE_DEPTH=2
read: prep -top aks_fv_read_id

[files]
${AKS_ROOT}/rtl/common/aks_assert.svh
${AKS_ROOT}/rtl/lpm/aks_lpm_pkg.sv
${AKS_ROOT}/rtl/lpm/aks_rw_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_reg_slice.sv
${AKS_ROOT}/rtl/common/aks_rr_arb.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/lpm/aks_cb_pending.sv
${AKS_ROOT}/rtl/lpm/aks_cb_reissue.sv
${AKS_ROOT}/rtl/lpm/aks_cpl_buf.sv
${AKS_ROOT}/rtl/common/aks_find_first.sv
${AKS_ROOT}/rtl/lpm/aks_rs_id_pool.sv
${AKS_ROOT}/rtl/lpm/aks_rs_port.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_cpl_order.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_read_id.sv
