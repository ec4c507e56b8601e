`verilator_config

// wac_pkg carries the constants and helpers of every unit, and a build of the
// model without the RTL uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/wac_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wac_pkg.sv" -match "*cand*"
