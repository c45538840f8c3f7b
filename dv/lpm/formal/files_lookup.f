+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/lpm/aks_lpm_pkg.sv
${AKS_ROOT}/rtl/lpm/aks_rw_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_reg_slice.sv
${AKS_ROOT}/rtl/common/aks_rr_arb.sv
${AKS_ROOT}/rtl/common/aks_find_first.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/lpm/aks_rs_id_pool.sv
${AKS_ROOT}/rtl/lpm/aks_rs_port.sv
${AKS_ROOT}/rtl/lpm/aks_cb_pending.sv
${AKS_ROOT}/rtl/lpm/aks_cb_reissue.sv
${AKS_ROOT}/rtl/lpm/aks_cpl_buf.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_cpl_order.sv
${AKS_ROOT}/dv/lpm/formal/aks_fv_read_id.sv
