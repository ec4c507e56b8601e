[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_bank_switch_formal --blackboxed-module fakeram7_256x32 --blackboxed-module wac_config_tables wac_pkg.sv fakeram7_256x32.sv wac_ram_1rw.sv wac_config_tables.sv wac_config.sv wac_bank_switch_props.sv wac_bank_switch_formal.sv
prep -top wac_bank_switch_formal
cutpoint -blackbox
# the tables take a minute to elaborate, long/bank_tables.sby proves TablesHeld
select -assert-min 1 c:*TablesHeld
chformal -remove c:*TablesHeld

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/macros/fakeram7_256x32.sv
../../rtl/wac_ram_1rw.sv
../../rtl/wac_config_tables.sv
../../rtl/wac_config.sv
wac_formal.svh
wac_bank_switch_props.sv
wac_bank_switch_formal.sv
