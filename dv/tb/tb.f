+incdir+${WAC_ROOT}/dv/model
+incdir+${WAC_ROOT}/dv/tb
${WAC_ROOT}/dv/model/wac_model.vlt
${WAC_ROOT}/dv/model/wac_model_pkg.sv
${WAC_ROOT}/dv/tb/wac_detector_pkg.sv
${WAC_ROOT}/dv/tb/wac_tb_if.sv
${WAC_ROOT}/dv/tb/wac_tb_pkg.sv
${WAC_ROOT}/dv/tb/wac_tb_tests_pkg.sv
${WAC_ROOT}/dv/tb/wac_tb_top.sv
-f ${WAC_ROOT}/dv/formal/formal.f
