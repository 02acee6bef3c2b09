# Every supply net must reach every placed macro and the pins of the grid.
# check_power_grid stops the step with an error when it does not.
foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning \
    -error_file $::env(REPORTS_DIR)/2_grid_check_$net.rpt
  puts "lnl grid check $net: connected"
}
