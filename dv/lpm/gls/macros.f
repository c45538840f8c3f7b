${AKS_ROOT}/dv/lpm/gls/fakeram7_256x256.sv
${AKS_ROOT}/dv/lpm/gls/fakeregfile_128x64.sv
