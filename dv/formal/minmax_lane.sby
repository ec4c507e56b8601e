[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top wac_minmax_walk -G Width=4 wac_minmax_lane.sv wac_minmax_lane_props.sv wac_minmax_walk.sv
prep -top wac_minmax_walk

[files]
../../rtl/wac_assert.svh
../../rtl/wac_minmax_lane.sv
wac_formal.svh
wac_minmax_lane_props.sv
wac_minmax_walk.sv
