[options]
mode cover
depth 10

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_cand_fifo -G Depth=4 wac_pkg.sv wac_ram_1r1w.sv fakeregfile_64x64.sv wac_cand_fifo.sv wac_cand_fifo_props.sv
prep -top wac_cand_fifo

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_ram_1r1w.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/wac_cand_fifo.sv
wac_formal.svh
wac_cand_fifo_props.sv
