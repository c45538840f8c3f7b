+incdir+${AKS_ROOT}/rtl/common
+libext+.sv
-y ${AKS_ROOT}/rtl/common
${AKS_ROOT}/rtl/ecmp/aks_ecmp_pkg.sv
${AKS_ROOT}/rtl/ecmp/aks_ecmp_hash.sv
${AKS_ROOT}/dv/ecmp/unit/hash/tb_aks_ecmp_hash.sv
