${WAC_ROOT}/rtl/macros/fakeregfile_64x64.sv
${WAC_ROOT}/rtl/macros/fakeregfile_128x64.sv
${WAC_ROOT}/rtl/macros/fakeram7_256x32.sv
