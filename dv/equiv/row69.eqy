[gold]
read_slang -DSYNTHESIS --top row69_shapes gold/rtl/wac_ram_1rw.sv gold/dv/equiv/row69_shapes.sv --blackboxed-module fakeram7_256x32 gold/rtl/macros/fakeram7_256x32.sv
prep -top row69_shapes

[gate]
read_slang -DSYNTHESIS --top row69_shapes gate/rtl/wac_ram_1rw.sv gate/dv/equiv/row69_shapes.sv --blackboxed-module fakeram7_256x32 gate/rtl/macros/fakeram7_256x32.sv
prep -top row69_shapes

[strategy sat]
use sat
depth 5
