${AKS_ROOT}/dv/common/gls/fakeram7_2048x39.sv
${AKS_ROOT}/dv/common/gls/fakeram7_256x32.sv
${AKS_ROOT}/dv/common/gls/fakeregfile_128x64.sv
