+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/acl/aks_acl_pkg.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_clock_gate.sv
${AKS_ROOT}/rtl/acl/aks_acl_count.sv
${AKS_ROOT}/rtl/acl/aks_acl_tree_stage.sv
${AKS_ROOT}/rtl/acl/aks_acl_resolve.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_count.sv
${AKS_ROOT}/dv/acl/formal/aks_fv_resolve.sv
