[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_event_timer wac_pkg.sv wac_event_timer.sv wac_event_timer_props.sv wac_event_order_props.sv
prep -top wac_event_timer

[files]
../../../rtl/wac_pkg.sv
../../../rtl/wac_assert.svh
../../../rtl/wac_event_timer.sv
../wac_formal.svh
../wac_event_timer_props.sv
../wac_event_order_props.sv
