+incdir+${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/ecmp/aks_ecmp_pkg.sv
${AKS_ROOT}/rtl/common/aks_fifo.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/common/aks_ram_1rw.sv
${AKS_ROOT}/rtl/common/aks_bubble_intake.sv
${AKS_ROOT}/rtl/common/aks_cmd_queue.sv
${AKS_ROOT}/rtl/common/aks_status_fifo.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_intake.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_hash.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_group.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_activity.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_bucket.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_result.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_update.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_order.sv
${AKS_ROOT}/dv/ecmp/formal/aks_fv_ecmp_status.sv
