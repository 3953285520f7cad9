# Timing repair limit of a layout run

# Let timing repair insert up to MK_REPAIR_BUFFER_PERCENT buffers. The flow's own cap of 20% of
# the instances is fewer than a unit needs when hundreds of its inputs enter flops directly,
# because each such input needs about 140 ps of hold buffers at the slow corner.
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent $::env(MK_REPAIR_BUFFER_PERCENT) {*}$args
  }
}
