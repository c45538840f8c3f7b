+incdir+${AKS_ROOT}/dv/lpm/tb
+incdir+${AKS_ROOT}/dv/lpm/tests
${AKS_ROOT}/dv/common/aks_bfm_pkg.sv
${AKS_ROOT}/dv/common/aks_bfm_axis_source.sv
${AKS_ROOT}/dv/common/aks_bfm_axis_sink.sv
${AKS_ROOT}/dv/common/aks_bfm_axil_host.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb_pkg.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb_key_source.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb_result_sink.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb_axi_mem.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb_axil_host.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb_update_monitor.sv
${AKS_ROOT}/dv/lpm/tb/aks_tb.sv
