[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_bin_index wac_pkg.sv wac_bin_index.sv wac_hit_buffers_props.sv
prep -top wac_bin_index
# the bin counts are data, only the build control and the flags are kept
cutpoint w:bins_q
opt_clean

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_bin_index.sv
wac_formal.svh
wac_hit_buffers_props.sv
