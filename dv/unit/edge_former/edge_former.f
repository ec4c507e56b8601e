+incdir+${WAC_ROOT}/rtl
${WAC_ROOT}/rtl/wac_pkg.sv
${WAC_ROOT}/rtl/wac_edge_former.sv
${WAC_ROOT}/dv/unit/edge_former/tb_edge_former.sv
