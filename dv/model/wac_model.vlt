`ifdef VERILATOR
`verilator_config

// wac_pkg carries the constants and helpers of every unit, and a build of the
// model without the RTL uses only some of them. The guard hides the
// configuration from slang, which reads the same file list.
lint_off -rule UNUSEDPARAM -file "*rtl/wac_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wac_pkg.sv" -match "*cand*"
`endif
