# Gold and gate in one miter. Logic that is the same in both merges in opt,
# so no invariant is needed.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top wac_rphi_cot +incdir+gold gold/wac_pkg.sv gold/wac_rphi_pkg.sv gold/wac_rphi_cot.sv
rename wac_rphi_cot gold_cot
read_slang -DSYNTHESIS --top wac_rphi_cot +incdir+gate gate/wac_pkg.sv gate/wac_rphi_pkg.sv gate/wac_rphi_cot.sv
rename wac_rphi_cot gate_cot
proc
miter -equiv -flatten -make_assert gold_cot gate_cot miter
hierarchy -top miter
opt -full

[files]
gold gold/rtl
gate gate/rtl
