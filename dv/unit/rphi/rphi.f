+incdir+${WAC_ROOT}/rtl
+incdir+${WAC_ROOT}/dv/unit/rphi
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_ram_1r1w.sv
${WAC_ROOT}/rtl/macros/fakeregfile_64x64.sv
${WAC_ROOT}/rtl/macros/fakeregfile_128x64.sv
${WAC_ROOT}/rtl/wac_rphi_pkg.sv
${WAC_ROOT}/rtl/wac_minmax_lane.sv
${WAC_ROOT}/rtl/wac_rphi_select.sv
${WAC_ROOT}/rtl/wac_rphi_cot.sv
${WAC_ROOT}/rtl/wac_rphi_entry.sv
${WAC_ROOT}/rtl/wac_rphi_stage.sv
${WAC_ROOT}/rtl/wac_rphi_accept.sv
${WAC_ROOT}/rtl/wac_cand_fifo.sv
${WAC_ROOT}/rtl/wac_rphi.sv
${WAC_ROOT}/dv/unit/rphi/rphi_ref_pkg.sv
${WAC_ROOT}/dv/unit/rphi/tb_rphi.sv
