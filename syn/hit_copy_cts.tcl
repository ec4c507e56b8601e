# Timing repair after clock-tree synthesis, in place of the flow's own, with
# the buffer allowance raised from 20 % to 100 % of the instances. The read
# copy is mostly macros, so its few thousand cells would cap hold repair at
# about 1,300 buffers, while each of its 560 write pins needs a chain of them.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after hold repair: $message"
}
check_placement -verbose
