${AKS_ROOT}/dv/lpm/cover/aks_cov_lpm.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_cpl_buf.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_rs_port.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_rw_issue.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_rw_context.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_range_write.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_ctrl_status.sv
${AKS_ROOT}/dv/lpm/cover/aks_cov_bind.sv
