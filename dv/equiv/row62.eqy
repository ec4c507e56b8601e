[gold]
read_slang -DSYNTHESIS --top wac_fit_chi2 +incdir+gold/rtl gold/rtl/wac_pkg.sv gold/rtl/wac_fit_pkg.sv gold/rtl/wac_fit_chi2.sv
prep -top wac_fit_chi2

[gate]
read_slang -DSYNTHESIS --top wac_fit_chi2 +incdir+gate/rtl gate/rtl/wac_pkg.sv gate/rtl/wac_fit_pkg.sv gate/rtl/wac_fit_chi2.sv
prep -top wac_fit_chi2

[strategy sat]
use sat
depth 5
