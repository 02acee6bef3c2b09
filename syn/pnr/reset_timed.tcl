# From clock-tree synthesis on, the reset paths are timed for setup and hold
# at data pins and for recovery and removal at asynchronous ones
set lnl_reset_ports [get_ports -quiet {rst rst_n trst_n} -filter "direction == input"]
if { [llength $lnl_reset_ports] > 0 } {
  unset_path_exceptions -from $lnl_reset_ports
  puts "lnl reset paths timed from [lmap port $lnl_reset_ports {get_full_name $port}]"
}

source $::env(LNL_PNR_DIR)/buffer_limit.tcl
