${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_intake.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_hash.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_group.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_activity.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_bucket.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_result.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_update.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_ctrl.sv
${AKS_ROOT}/dv/ecmp/cover/aks_cov_ecmp_bind.sv
