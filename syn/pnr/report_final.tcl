# Routed timing, and the grid check again with every cell placed
source $::env(LNL_PNR_DIR)/report.tcl
lnl_report final
foreach net {VDD VSS} {
  check_power_grid -net $net -error_file $::env(REPORTS_DIR)/6_grid_check_$net.rpt
  puts "lnl grid check $net: connected"
}
