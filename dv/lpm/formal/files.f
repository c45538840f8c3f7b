+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/lpm/aks_lpm_pkg.sv
${AKS_ROOT}/rtl/lpm/aks_rw_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_reg_slice.sv
${AKS_ROOT}/rtl/common/aks_rr_arb.sv
${AKS_ROOT}/rtl/common/aks_find_first.sv
${AKS_ROOT}/rtl/lpm/aks_rs_id_pool.sv
${AKS_ROOT}/rtl/lpm/aks_epoch_tracker.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/lpm/aks_group_alloc.sv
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
