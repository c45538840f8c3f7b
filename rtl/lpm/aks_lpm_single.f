+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/lpm/aks_lpm_pkg.sv
${AKS_ROOT}/rtl/lpm/aks_rw_pkg.sv
${AKS_ROOT}/rtl/common/aks_reset_sync.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_axil_slave.sv
${AKS_ROOT}/rtl/common/aks_code_count.sv
${AKS_ROOT}/rtl/common/aks_reg_slice.sv
${AKS_ROOT}/rtl/common/aks_rr_arb.sv
${AKS_ROOT}/rtl/common/aks_find_first.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/lpm/aks_key_intake.sv
${AKS_ROOT}/rtl/lpm/aks_rs_id_pool.sv
${AKS_ROOT}/rtl/lpm/aks_rs_port.sv
${AKS_ROOT}/rtl/lpm/aks_read_sched.sv
${AKS_ROOT}/rtl/lpm/aks_cb_pending.sv
${AKS_ROOT}/rtl/lpm/aks_cb_reissue.sv
${AKS_ROOT}/rtl/lpm/aks_cpl_buf.sv
${AKS_ROOT}/rtl/lpm/aks_rw_issue.sv
${AKS_ROOT}/rtl/lpm/aks_rw_context.sv
${AKS_ROOT}/rtl/lpm/aks_rw_modify.sv
${AKS_ROOT}/rtl/lpm/aks_rw_write_port.sv
${AKS_ROOT}/rtl/lpm/aks_range_write.sv
${AKS_ROOT}/rtl/lpm/aks_group_alloc.sv
${AKS_ROOT}/rtl/lpm/aks_epoch_tracker.sv
${AKS_ROOT}/rtl/lpm/aks_cs_regs.sv
${AKS_ROOT}/rtl/lpm/aks_ctrl_status.sv
${AKS_ROOT}/rtl/lpm/aks_lpm.sv
${AKS_ROOT}/rtl/lpm/aks_lpm_single.sv
