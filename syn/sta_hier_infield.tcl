# Per-unit cells and setup slack of the hierarchical in-field netlist
set top lnl_top_infield
set sdc syn/lnl_infield.sdc
set out build/synth_hier_infield
source syn/sta_hier.tcl
