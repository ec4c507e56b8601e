# Timing repair after clock-tree synthesis, in place of the flow's own, with
# the buffer allowance raised from 20 % to 100 % of the instances. It is meant
# for a unit whose port hold fixes outnumber its cells (see the Makefile), where
# the default cap stops hold repair part way.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after hold repair: $message"
}
check_placement -verbose
