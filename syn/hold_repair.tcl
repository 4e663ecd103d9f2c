# Hold repair with a larger buffer allowance than the flow's own 20% of the design.
rename repair_timing_helper repair_timing_helper_base

proc repair_timing_helper { args } {
  repair_timing_helper_base {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
