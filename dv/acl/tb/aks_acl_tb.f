+incdir+${AKS_ROOT}/dv/acl/tb
+incdir+${AKS_ROOT}/dv/acl/tests
-f ${AKS_ROOT}/dv/common/aks_bfm.f
${AKS_ROOT}/dv/acl/tb/aks_acl_tb_pkg.sv
${AKS_ROOT}/dv/acl/tb/aks_acl_tb_monitor.sv
${AKS_ROOT}/dv/acl/tb/aks_acl_tb.sv
