# Timing repair allowance

# Give hold repair a larger buffer allowance than the flow's 20 percent of the
# instances. Outputs that leave straight from a register need a chain of hold
# buffers each at the fast corner, and bpsw_cfg drives about 6,200 such output
# bits, which took 9,671 buffers before the flow stopped at its limit (RSZ-0060).
if { [info procs repair_timing_flow] == "" } {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper { args } {
    repair_timing_flow {*}$args -max_buffer_percent $::env(BPSW_HOLD_BUFFER_PERCENT)
  }
}
