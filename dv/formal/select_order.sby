[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_select -G NumTracks=3 -G Keep=2 wac_pkg.sv wac_ram_1r1w.sv fakeregfile_64x64.sv wac_select.sv wac_select_props.sv
prep -top wac_select

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_ram_1r1w.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/wac_select.sv
wac_formal.svh
wac_select_props.sv
