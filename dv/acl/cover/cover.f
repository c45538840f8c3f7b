${AKS_ROOT}/dv/acl/cover/aks_cov_acl_intake.sv
${AKS_ROOT}/dv/acl/cover/aks_cov_acl_update.sv
${AKS_ROOT}/dv/acl/cover/aks_cov_acl_ctrl.sv
${AKS_ROOT}/dv/acl/cover/aks_cov_acl_count.sv
${AKS_ROOT}/dv/acl/cover/aks_cov_acl_resolve.sv
${AKS_ROOT}/dv/acl/cover/aks_cov_acl_result.sv
${AKS_ROOT}/dv/acl/cover/aks_cov_acl_bind.sv
