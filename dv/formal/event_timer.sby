[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_event_timer wac_pkg.sv wac_event_timer.sv wac_event_timer_props.sv wac_event_order_props.sv
prep -top wac_event_timer
# only the release spacing and the bank flags of the order checker are
# proved here, long/event_order.sby proves the rest
select -assert-count 1 c:u_event_order_props.ReleaseGap
select -assert-count 1 c:u_event_order_props.ReleaseOneCycle
select -assert-count 7 c:u_event_order_props.*EntryBankBusy
chformal -remove c:u_event_order_props.* c:u_event_order_props.ReleaseGap %d c:u_event_order_props.ReleaseOneCycle %d c:u_event_order_props.*EntryBankBusy %d

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_event_timer.sv
wac_formal.svh
wac_event_timer_props.sv
wac_event_order_props.sv
