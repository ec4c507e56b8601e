`verilator_config

// Assertions sample the reset inside disable iff, while the flops use it
// asynchronously, and the ready outputs are the released reset itself.
lint_off -rule SYNCASYNCNET

// Constants and fields kept for the r-z stage, the fitter and the selector.
lint_off -rule UNUSEDPARAM -file "*/rtl/wac_pkg.sv"

// Only the minmax estimate of a candidate goes into the interim track beat.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wac_pkg.sv" -match "*cand*"
