# Hold buffer budget of the CTS and global-route timing repair
#
# The flow calls repair_timing without -max_buffer_percent, so the resizer
# stops with an error once hold repair has inserted buffers for 20% of the
# instances. We wrap the flow's helper to pass HOLD_BUFFER_PERCENT instead.
# Sourced as PRE_CTS_TCL and PRE_GLOBAL_ROUTE_TCL, each in its own process.

if {[info commands abd_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper abd_flow_repair_timing_helper

  proc repair_timing_helper {args} {
    abd_flow_repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
  }
}
puts "hold repair: buffer budget $::env(HOLD_BUFFER_PERCENT)% of the instances"
