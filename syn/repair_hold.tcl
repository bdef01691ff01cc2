# hold repair buffer limit
# The flow calls repair_timing without -max_buffer_percent, so its hold repair stops
# once it has inserted buffers for a fifth of the instances. The command is wrapped to
# pass the limit of BRG_HOLD_BUFFER_PERCENT instead, unless the caller gives its own.
if {[info commands brg_flow_repair_timing] eq ""} {
  rename repair_timing brg_flow_repair_timing
}

proc repair_timing {args} {
  if {"-max_buffer_percent" ni $args} {
    lappend args -max_buffer_percent $::env(BRG_HOLD_BUFFER_PERCENT)
    puts "repair_timing: hold buffers limited to $::env(BRG_HOLD_BUFFER_PERCENT)% of the instances"
  }
  uplevel 1 [list brg_flow_repair_timing {*}$args]
}
