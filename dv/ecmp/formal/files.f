+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/ecmp/aks_ecmp_pkg.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_activity.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_group.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_activity.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_offset.sv
