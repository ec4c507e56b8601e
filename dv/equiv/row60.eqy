[gold]
read_slang -DSYNTHESIS --top wac_seed_bound +incdir+gold/rtl gold/rtl/wac_pkg.sv gold/rtl/wac_seed_bound.sv
prep -top wac_seed_bound

[gate]
read_slang -DSYNTHESIS --top wac_seed_bound +incdir+gate/rtl gate/rtl/wac_pkg.sv gate/rtl/wac_seed_bound.sv
prep -top wac_seed_bound

[strategy sat]
use sat
depth 5
