[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_out_sched --blackboxed-module fakeregfile_128x64 wac_pkg.sv wac_ram_1r1w.sv fakeregfile_128x64.sv wac_out_sched.sv wac_out_sched_props.sv
prep -top wac_out_sched
cutpoint -blackbox

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/wac_out_sched.sv
wac_formal.svh
wac_out_sched_props.sv
