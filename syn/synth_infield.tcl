# Flat synthesis of the in-field build
set top lnl_top_infield
set file_list rtl/lnl_infield.f
set out build/synth_infield
source syn/synth.tcl
