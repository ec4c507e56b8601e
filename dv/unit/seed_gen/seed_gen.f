+incdir+${WAC_ROOT}/rtl
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_seed_bound.sv
${WAC_ROOT}/rtl/wac_seed_cot.sv
${WAC_ROOT}/rtl/wac_seed_held.sv
${WAC_ROOT}/rtl/wac_seed_walk.sv
${WAC_ROOT}/rtl/wac_seed_read.sv
${WAC_ROOT}/rtl/wac_seed_form.sv
${WAC_ROOT}/rtl/wac_seed_engine.sv
${WAC_ROOT}/rtl/wac_seed_gen.sv
${WAC_ROOT}/dv/unit/seed_gen/tb_seed_gen_pkg.sv
${WAC_ROOT}/dv/unit/seed_gen/tb_seed_gen.sv
