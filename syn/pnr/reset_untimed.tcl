# The reset nets have no buffers before placement, so paths from the reset
# ports are left out of timing until then, and reset_timed.tcl takes the
# exception away again.
set lnl_reset_ports [get_ports -quiet {rst rst_n trst_n} -filter "direction == input"]
if { [llength $lnl_reset_ports] > 0 } {
  set_false_path -from $lnl_reset_ports
}
