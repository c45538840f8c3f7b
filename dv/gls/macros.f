${AKS_ROOT}/dv/gls/fakeram7_256x256.sv
${AKS_ROOT}/dv/gls/fakeregfile_128x64.sv
