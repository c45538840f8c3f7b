+incdir+${AKS_ROOT}/rtl/common
+libext+.sv
-y ${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/ecmp/aks_ecmp_pkg.sv
${AKS_ROOT}/rtl/common/aks_ram_1r1w.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_activity.sv
${AKS_ROOT}/dv/ecmp/unit/activity/tb_aks_ecmp_activity.sv
