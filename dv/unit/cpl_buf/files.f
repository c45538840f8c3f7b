${AKS_ROOT}/dv/unit/cpl_buf/tb_aks_cpl_buf.sv
