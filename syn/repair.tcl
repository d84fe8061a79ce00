# Timing repair settings for the flow's clock-tree and global-route steps

# Let repair add as many buffers as hold needs. mh_lctl registers the 512-bit
# receive word straight from its ports, so it needs a hold buffer on most of
# those paths to reach the hold margin. That is more than the resizer's default
# cap of 20% of the instances, where it stops the step with RSZ-0060.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent 100 {*}$args
}
