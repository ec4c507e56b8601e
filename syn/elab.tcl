set root $::env(WAC_ROOT)

# Macros are black boxes described by their Liberty views.
foreach macro {fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x32} {
  yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}

yosys read_slang -DSYNTHESIS --top wac_top -f $root/rtl/wac.f
yosys hierarchy -check -top wac_top
yosys proc
yosys opt_clean

# No latch, no combinational loop, no undriven or multiply driven net
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -initdrv
yosys stat -top wac_top
