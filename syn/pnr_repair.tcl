# =============================================================================
# pnr_repair.tcl : timing repair limit for unit layout
# =============================================================================

# Every input that is registered directly needs hold buffering, because the
# 50 ps uncertainty and the 20 ps repair margin exceed the 32 ps minimum port
# delay. In the small units that is more buffers than the resizer's default
# limit of 20% of the instances, so the limit is raised for each repair step.
if {[info commands repair_timing_flow] eq ""} {
  rename repair_timing repair_timing_flow
  proc repair_timing {args} {
    repair_timing_flow -max_buffer_percent 60 {*}$args
  }
}
