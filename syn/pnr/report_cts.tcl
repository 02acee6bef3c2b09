# Timing after clock-tree synthesis, before routing. In a top the blocks are
# timed through their abstracts here.
source $::env(LNL_PNR_DIR)/report.tcl
lnl_report cts
