`verilator_config

// Assertions sample the reset inside disable iff, while the flops use it
// asynchronously, and the ready outputs are the released reset itself.
lint_off -rule SYNCASYNCNET
