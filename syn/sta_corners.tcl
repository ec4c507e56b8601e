source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set out [open $::env(REPORTS_DIR)/7_corners.rpt w]

# ROUTED NETS
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $out "nets routed $routed"
puts $out "nets unrouted $unrouted"

# WORST SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$path eq ""} {
      puts $out "slack $corner $check none"
      continue
    }
    puts $out [format "slack %s %s %.1f" $corner $check [get_property $path slack]]
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1
  }
}
close $out
