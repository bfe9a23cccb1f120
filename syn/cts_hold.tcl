# Repair hold once more behind the clock tree with room for more buffers. The stock repair stops
# at 20 % of the instance count, which the wide register-to-register moves of the DMA data path
# exceed at the fast corner.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "detailed placement after hold repair failed: $message"
}
check_placement -verbose
