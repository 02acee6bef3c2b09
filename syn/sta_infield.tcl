# Setup timing of the flat in-field netlist
set top lnl_top_infield
set sdc syn/lnl_infield.sdc
set out build/synth_infield
source syn/sta.tcl
