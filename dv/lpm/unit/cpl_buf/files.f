${AKS_ROOT}/dv/lpm/unit/cpl_buf/tb_aks_cpl_buf.sv
