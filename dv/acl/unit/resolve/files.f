+incdir+${AKS_ROOT}/rtl/common
+libext+.sv
-y ${AKS_ROOT}/rtl/common
-y ${AKS_ROOT}/rtl/acl
${AKS_ROOT}/rtl/acl/aks_acl_pkg.sv
${AKS_ROOT}/dv/acl/unit/resolve/tb_aks_acl_resolve.sv
