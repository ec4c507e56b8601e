+incdir+${WAC_ROOT}/rtl
+incdir+${WAC_ROOT}/dv/model
${WAC_ROOT}/dv/model/wac_model.vlt
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_fit_pkg.sv
${WAC_ROOT}/rtl/wac_fit_mac.sv
${WAC_ROOT}/rtl/wac_fit_chi2.sv
${WAC_ROOT}/rtl/wac_fit.sv
${WAC_ROOT}/dv/model/wac_model_pkg.sv
${WAC_ROOT}/dv/unit/fit/tb_fit_pkg.sv
${WAC_ROOT}/dv/unit/fit/tb_fit.sv
