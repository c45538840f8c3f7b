${AKS_ROOT}/dv/common/aks_bfm_pkg.sv
${AKS_ROOT}/dv/common/aks_bfm_axis_source.sv
${AKS_ROOT}/dv/common/aks_bfm_axis_sink.sv
${AKS_ROOT}/dv/common/aks_bfm_axil_host.sv
