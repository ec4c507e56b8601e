[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top wac_hit_layer wac_pkg.sv wac_fifo.sv wac_bin_index.sv wac_hit_ends.sv wac_hit_layer.sv wac_hit_buffers_props.sv wac_hit_writes_props.sv
prep -top wac_hit_layer
# The bin counts and the order-check leads are left free, so every keep
# decision is allowed. The read-side outputs play no part in the writes.
cutpoint w:bins_q w:home_lead_q w:left_lead_q w:right_lead_q
delete -port w:wr_data_o w:wr_addr_o w:run_o w:disk_run_o w:idx_o w:drop_o w:drop_seq_o w:drop_buf_o
opt_clean

[files]
../../rtl/wac_pkg.sv
../../rtl/wac_assert.svh
../../rtl/wac_fifo.sv
../../rtl/wac_bin_index.sv
../../rtl/wac_hit_ends.sv
../../rtl/wac_hit_layer.sv
wac_formal.svh
wac_hit_buffers_props.sv
wac_hit_writes_props.sv
