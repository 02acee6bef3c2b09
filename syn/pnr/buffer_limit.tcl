# Buffer limit of hold repair, for the runs that set one in the run table.
# The flow passes no limit to repair_timing, whose default of 20% of the
# instances (at least 100) stops the repair of units with many short paths
# from their inputs, so we wrap the flow's helper to pass the run's own.
if { [info exists ::env(LNL_BUFFER_PERCENT)] && $::env(LNL_BUFFER_PERCENT) ne ""
     && [info commands lnl_flow_repair_timing] eq "" } {
  rename repair_timing_helper lnl_flow_repair_timing
  proc repair_timing_helper { args } {
    lnl_flow_repair_timing -max_buffer_percent $::env(LNL_BUFFER_PERCENT) {*}$args
  }
  puts "lnl hold repair buffer limit: $::env(LNL_BUFFER_PERCENT)% of the instances"
}
