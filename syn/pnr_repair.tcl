# =============================================================================
# pnr_repair.tcl : timing repair limit for unit layout
# =============================================================================

# Every input that is registered directly needs about 70 ps of hold buffering
# against the ideal zero minimum delay and the 50 ps uncertainty. In the small
# units that is more buffers than the resizer's default limit of 20% of the
# instances, so the limit is raised for the repair of each step.
if {[info commands repair_timing_flow] eq ""} {
  rename repair_timing repair_timing_flow
  proc repair_timing {args} {
    repair_timing_flow -max_buffer_percent 60 {*}$args
  }
}
