${AKS_ROOT}/dv/lpm/unit/range_write/tb_aks_range_write.sv
