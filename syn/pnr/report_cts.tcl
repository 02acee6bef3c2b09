# Timing and cell count after clock-tree synthesis and its repair
source $::env(LNL_PNR_DIR)/report.tcl
lnl_report cts
