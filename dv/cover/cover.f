${AKS_ROOT}/dv/cover/aks_cov_lpm.sv
${AKS_ROOT}/dv/cover/aks_cov_cpl_buf.sv
${AKS_ROOT}/dv/cover/aks_cov_rs_port.sv
${AKS_ROOT}/dv/cover/aks_cov_bind.sv
