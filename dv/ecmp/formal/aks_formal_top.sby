# ============================================================================
# aks_formal_top.sby
# Proofs of ECMP bubble order, result and status flow
# ============================================================================

[tasks]
ecmp_order        order prove
ecmp_status       status prove
cover_ecmp_order  order cover
cover_ecmp_status status cover

[options]
prove: mode prove
ecmp_order: depth 2
ecmp_status: depth 3
cover: mode cover
cover: vcd off
cover_ecmp_order: depth 28
cover_ecmp_status: depth 40
# Wall-clock limit, wide because make ci runs every proof beside the
# simulations and a cover that needs two minutes alone can take five
timeout 1200

[engines]
ecmp_status: smtbmc bitwuzla
~ecmp_status: smtbmc --nomem bitwuzla

[script]
ecmp_order: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_ecmp_pkg.sv aks_fifo.sv aks_ram_1r1w.sv aks_ram_1rw.sv aks_bubble_intake.sv aks_cmd_queue.sv aks_status_fifo.sv aks_ecmp_intake.sv aks_ecmp_hash.sv aks_ecmp_group.sv aks_ecmp_activity.sv aks_ecmp_bucket.sv aks_ecmp_result.sv aks_ecmp_update.sv aks_fv_ecmp_order.sv --top aks_fv_ecmp_order -G GROUP_COUNT=4 -G BUCKET_COUNT=128
cover_ecmp_order: read_slang -D FORMAL -D AKS_ASSERT_OFF -D AKS_FV_SETTLE aks_ecmp_pkg.sv aks_fifo.sv aks_ram_1r1w.sv aks_ram_1rw.sv aks_bubble_intake.sv aks_cmd_queue.sv aks_status_fifo.sv aks_ecmp_intake.sv aks_ecmp_hash.sv aks_ecmp_group.sv aks_ecmp_activity.sv aks_ecmp_bucket.sv aks_ecmp_result.sv aks_ecmp_update.sv aks_fv_ecmp_order.sv --top aks_fv_ecmp_order -G GROUP_COUNT=4 -G BUCKET_COUNT=128
ecmp_status: read_slang -D FORMAL -D AKS_ASSERT_OFF aks_ecmp_pkg.sv aks_fifo.sv aks_ram_1r1w.sv aks_ram_1rw.sv aks_bubble_intake.sv aks_cmd_queue.sv aks_status_fifo.sv aks_ecmp_intake.sv aks_ecmp_hash.sv aks_ecmp_group.sv aks_ecmp_activity.sv aks_ecmp_bucket.sv aks_ecmp_result.sv aks_ecmp_update.sv aks_fv_ecmp_status.sv --top aks_fv_ecmp_status -G GROUP_COUNT=64 -G BUCKET_COUNT=1024
cover_ecmp_status: read_slang -D FORMAL -D AKS_ASSERT_OFF -D AKS_FV_SETTLE aks_ecmp_pkg.sv aks_fifo.sv aks_ram_1r1w.sv aks_ram_1rw.sv aks_bubble_intake.sv aks_cmd_queue.sv aks_status_fifo.sv aks_ecmp_intake.sv aks_ecmp_hash.sv aks_ecmp_group.sv aks_ecmp_activity.sv aks_ecmp_bucket.sv aks_ecmp_result.sv aks_ecmp_update.sv aks_fv_ecmp_status.sv --top aks_fv_ecmp_status -G GROUP_COUNT=4 -G BUCKET_COUNT=128
order: prep -top aks_fv_ecmp_order
status: prep -top aks_fv_ecmp_status
cover: async2sync
cover: chformal -lower
cover: sim -clock clk_i -resetn rst_ni -rstlen 1 -n 129 -zinit -w

[files]
${AKS_ROOT}/rtl/common/aks_assert.svh
${AKS_ROOT}/rtl/ecmp/aks_ecmp_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/common/aks_bubble_intake.sv
${AKS_ROOT}/rtl/common/aks_cmd_queue.sv
${AKS_ROOT}/rtl/common/aks_status_fifo.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_intake.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_hash.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_group.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_activity.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_bucket.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_result.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_update.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_order.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_status.sv
