# Timing repair after the clock tree and after global routing may insert buffers up to
# HOLD_BUFFER_PERCENT of the design, where the flow's own allowance is 20%.
rename repair_timing_helper repair_timing_helper_base

proc repair_timing_helper { args } {
  repair_timing_helper_base {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
