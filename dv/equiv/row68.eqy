[gold]
read_slang -DSYNTHESIS --top row68_shapes gold/rtl/wac_ram_1r1w.sv gold/dv/equiv/row68_shapes.sv --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 gold/rtl/macros/fakeregfile_64x64.sv gold/rtl/macros/fakeregfile_128x64.sv
prep -top row68_shapes

[gate]
read_slang -DSYNTHESIS --top row68_shapes gate/rtl/wac_ram_1r1w.sv gate/dv/equiv/row68_shapes.sv --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 gate/rtl/macros/fakeregfile_64x64.sv gate/rtl/macros/fakeregfile_128x64.sv
prep -top row68_shapes

[strategy sat]
use sat
depth 5
