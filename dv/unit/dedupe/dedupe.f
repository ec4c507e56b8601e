+incdir+${WAC_ROOT}/rtl
+incdir+${WAC_ROOT}/dv/model
${WAC_ROOT}/dv/model/wac_model.vlt
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_ram_1r1w.sv
${WAC_ROOT}/rtl/wac_ram_1rw.sv
${WAC_ROOT}/rtl/macros/fakeregfile_64x64.sv
${WAC_ROOT}/rtl/macros/fakeregfile_128x64.sv
${WAC_ROOT}/rtl/macros/fakeram7_256x32.sv
${WAC_ROOT}/rtl/wac_dedupe.sv
${WAC_ROOT}/dv/model/wac_model_pkg.sv
${WAC_ROOT}/dv/unit/dedupe/tb_dedupe_pkg.sv
${WAC_ROOT}/dv/unit/dedupe/tb_dedupe.sv
