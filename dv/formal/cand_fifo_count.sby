[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_cand_fifo --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 wac_pkg.sv wac_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv wac_cand_fifo.sv wac_cand_fifo_props.sv
prep -top wac_cand_fifo
cutpoint -blackbox
# the order property needs the RAM contents and runs in cand_fifo_order.sby
select -assert-count 1 c:*FifoInOrder
chformal -remove c:*FifoInOrder
select -assert-none c:*FifoInOrder

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_ram_1r1w.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/wac_cand_fifo.sv
wac_formal.svh
wac_cand_fifo_props.sv
