# Clock-tree repair cap
# repair_timing stops at 20% of the instance count in buffers. The peel unit writes 30 macros through
# wide ports whose clocks arrive after the flops that drive them, and its hold repair needs more.
rename repair_timing_helper rk_flow_repair_timing_helper
proc repair_timing_helper {args} {
  rk_flow_repair_timing_helper -max_buffer_percent $::env(REPAIR_BUFFER_PERCENT) {*}$args
}
