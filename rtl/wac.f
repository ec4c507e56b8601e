+incdir+${WAC_ROOT}/rtl
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_rst_sync.sv
${WAC_ROOT}/rtl/wac_ram_1r1w.sv
${WAC_ROOT}/rtl/wac_ram_1rw.sv
${WAC_ROOT}/rtl/wac_config_tables.sv
${WAC_ROOT}/rtl/wac_config.sv
${WAC_ROOT}/rtl/wac_event_timer.sv
${WAC_ROOT}/rtl/wac_ingest_framer.sv
${WAC_ROOT}/rtl/wac_ingest_opener.sv
${WAC_ROOT}/rtl/wac_ingest.sv
${WAC_ROOT}/rtl/wac_edge_former.sv
${WAC_ROOT}/rtl/wac_fifo.sv
${WAC_ROOT}/rtl/wac_bin_index.sv
${WAC_ROOT}/rtl/wac_hit_ends.sv
${WAC_ROOT}/rtl/wac_hit_layer.sv
${WAC_ROOT}/rtl/wac_hit_copy.sv
${WAC_ROOT}/rtl/wac_hit_lead.sv
${WAC_ROOT}/rtl/wac_hit_sure.sv
${WAC_ROOT}/rtl/wac_hit_store.sv
${WAC_ROOT}/rtl/wac_seed_bound.sv
${WAC_ROOT}/rtl/wac_seed_cot.sv
${WAC_ROOT}/rtl/wac_seed_held.sv
${WAC_ROOT}/rtl/wac_seed_walk.sv
${WAC_ROOT}/rtl/wac_seed_read.sv
${WAC_ROOT}/rtl/wac_seed_form.sv
${WAC_ROOT}/rtl/wac_seed_engine.sv
${WAC_ROOT}/rtl/wac_seed_gen.sv
${WAC_ROOT}/rtl/wac_rphi_pkg.sv
${WAC_ROOT}/rtl/wac_minmax_lane.sv
${WAC_ROOT}/rtl/wac_rphi_select.sv
${WAC_ROOT}/rtl/wac_rphi_cot.sv
${WAC_ROOT}/rtl/wac_rphi_entry.sv
${WAC_ROOT}/rtl/wac_rphi_stage.sv
${WAC_ROOT}/rtl/wac_rphi_accept.sv
${WAC_ROOT}/rtl/wac_cand_fifo.sv
${WAC_ROOT}/rtl/wac_rphi.sv
${WAC_ROOT}/rtl/wac_rz_step.sv
${WAC_ROOT}/rtl/wac_rz.sv
${WAC_ROOT}/rtl/wac_dedupe.sv
${WAC_ROOT}/rtl/wac_fit_pkg.sv
${WAC_ROOT}/rtl/wac_fit_mac.sv
${WAC_ROOT}/rtl/wac_fit_chi2.sv
${WAC_ROOT}/rtl/wac_fit.sv
${WAC_ROOT}/rtl/wac_select.sv
${WAC_ROOT}/rtl/wac_out_sched.sv
${WAC_ROOT}/rtl/wac_top.sv
