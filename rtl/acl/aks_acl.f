+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/acl/aks_acl_pkg.sv
${AKS_ROOT}/rtl/common/aks_reset_sync.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_axil_slave.sv
${AKS_ROOT}/rtl/common/aks_bubble_intake.sv
${AKS_ROOT}/rtl/common/aks_cmd_queue.sv
${AKS_ROOT}/rtl/common/aks_status_fifo.sv
${AKS_ROOT}/rtl/common/aks_code_count.sv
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
${AKS_ROOT}/rtl/acl/aks_acl_regs.sv
${AKS_ROOT}/rtl/acl/aks_acl_ctrl.sv
${AKS_ROOT}/rtl/acl/aks_acl.sv
