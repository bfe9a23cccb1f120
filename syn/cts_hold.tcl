# Repair hold once more behind the clock tree with room for more buffers. The stock repair stops
# at 20 % of the instance count, short of what the units with wide registered ports and many macro
# inputs need.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "detailed placement after hold repair failed: $message"
}
check_placement -verbose
