${AKS_ROOT}/dv/unit/range_write/tb_aks_range_write.sv
