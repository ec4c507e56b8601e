+incdir+${WAC_ROOT}/rtl
+incdir+${WAC_ROOT}/dv/model
+incdir+${WAC_ROOT}/dv/unit/hit_store
${WAC_ROOT}/dv/model/wac_model.vlt
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_ram_1r1w.sv
${WAC_ROOT}/rtl/macros/fakeregfile_64x64.sv
${WAC_ROOT}/rtl/wac_fifo.sv
${WAC_ROOT}/rtl/wac_bin_index.sv
${WAC_ROOT}/rtl/wac_hit_layer.sv
${WAC_ROOT}/rtl/wac_hit_copy.sv
${WAC_ROOT}/rtl/wac_hit_lead.sv
${WAC_ROOT}/rtl/wac_hit_sure.sv
${WAC_ROOT}/rtl/wac_hit_store.sv
${WAC_ROOT}/dv/model/wac_model_pkg.sv
${WAC_ROOT}/dv/unit/hit_store/tb_hit_store_pkg.sv
${WAC_ROOT}/dv/unit/hit_store/tb_hit_store.sv
