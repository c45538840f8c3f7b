+incdir+${AKS_ROOT}/dv/ecmp/tb
+incdir+${AKS_ROOT}/dv/ecmp/tests
-f ${AKS_ROOT}/dv/common/aks_bfm.f
${AKS_ROOT}/dv/ecmp/tb/aks_ecmp_tb_pkg.sv
${AKS_ROOT}/dv/ecmp/tb/aks_ecmp_tb_monitor.sv
${AKS_ROOT}/dv/ecmp/tb/aks_ecmp_tb.sv
