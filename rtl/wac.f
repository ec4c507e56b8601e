+incdir+${WAC_ROOT}/rtl
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_rst_sync.sv
${WAC_ROOT}/rtl/wac_ram_1r1w.sv
${WAC_ROOT}/rtl/wac_config.sv
${WAC_ROOT}/rtl/wac_ingest.sv
${WAC_ROOT}/rtl/wac_edge_former.sv
${WAC_ROOT}/rtl/wac_hit_store.sv
${WAC_ROOT}/rtl/wac_seed_gen.sv
${WAC_ROOT}/rtl/wac_rphi.sv
${WAC_ROOT}/rtl/wac_out_sched.sv
${WAC_ROOT}/rtl/wac_top.sv
